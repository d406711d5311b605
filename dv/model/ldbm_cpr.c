#include <math.h>
#include <string.h>

#include "ldbm.h"

#define PI 3.14159265358979323846

static const int32_t cordic_step[12] = {8192, 4836, 2555, 1297, 651, 326, 163, 81, 41, 20, 10, 5};
static const int grid_log2[3] = {9, 8, 7};
static const int grid_levels[3] = {1, 2, 4};
static const int error_shift[3] = {4, 3, 2};

static int32_t round_real(double value)
{
    return (int32_t)floor(value + 0.5);
}

static void test_phase(int b, int32_t *c, int32_t *s)
{
    *c = round_real(128.0 * cos(2.0 * PI * (b - 16) / 128.0));
    *s = round_real(128.0 * sin(2.0 * PI * (b - 16) / 128.0));
}

static void fine_table(int f, int32_t *c, int32_t *s)
{
    *c = round_real(2048.0 * cos(2.0 * PI * f / 1024.0));
    *s = round_real(2048.0 * sin(2.0 * PI * f / 1024.0));
}

static int32_t decide(int32_t u, int format)
{
    int64_t k = ldbm_asr(u, grid_log2[format] + 1);
    int levels = grid_levels[format];

    if (k < -levels)
        k = -levels;
    if (k > levels - 1)
        k = levels - 1;
    return (int32_t)((2 * k + 1) << grid_log2[format]);
}

ldbm_cplx ldbm_slice(ldbm_cplx u, int format)
{
    ldbm_cplx a;

    a.re = decide(u.re, format);
    a.im = decide(u.im, format);
    return a;
}

/* vectoring cordic, angle in 2^-16 turn */
uint32_t ldbm_cpr_angle(int32_t re, int32_t im)
{
    int64_t x = re;
    int64_t y = im;
    uint32_t angle = 0;
    int i;

    if (re < 0) {
        x = -x;
        y = -y;
        angle = 0x8000;
    }
    for (i = 0; i < 12; i++) {
        int64_t x_shift = ldbm_asr(x, i);
        int64_t y_shift = ldbm_asr(y, i);

        if (y >= 0) {
            x += y_shift;
            y -= x_shift;
            angle += (uint32_t)cordic_step[i];
        } else {
            x -= y_shift;
            y += x_shift;
            angle -= (uint32_t)cordic_step[i];
        }
        angle &= 0xffff;
    }
    return angle;
}

/* angle moved by whole quarter turns to within an eighth of a turn of theta */
uint32_t ldbm_cpr_refined(uint32_t theta, uint32_t angle)
{
    uint32_t difference = (angle - theta) & 0xffff;
    int32_t offset = (int32_t)ldbm_sext(difference & 0x3fff, 14);

    return (theta + (uint32_t)offset) & 0xffff;
}

void ldbm_cpr_init(ldbm_cpr *cpr, int lanes, int upd, int upd_first, int rot_shift)
{
    memset(cpr, 0, sizeof(*cpr));
    cpr->lanes = lanes;
    cpr->upd = upd;
    cpr->upd_first = upd_first;
    cpr->rot_shift = rot_shift;
    cpr->m1 = 7;
    cpr->last_index[0] = cpr->last_index[1] = 16;
}

/* symbol turned by the conjugate of angle, as the derotation does it */
static ldbm_cplx turn_quadrant(ldbm_cplx v, int quadrant);

static ldbm_cplx derotate(ldbm_cplx z, uint32_t angle, int *quadrant, int32_t *c, int32_t *s)
{
    int reduced = (int)(((angle + 32) >> 6) & 1023);
    ldbm_cplx v;

    *quadrant = reduced >> 8;
    fine_table(reduced & 255, c, s);
    v = ldbm_cround((int64_t)z.re * *c + (int64_t)z.im * *s, (int64_t)z.im * *c - (int64_t)z.re * *s, 11, 12);
    return turn_quadrant(v, *quadrant);
}

static int32_t level_64qam(int32_t value)
{
    int64_t k = ldbm_asr(value, 8);

    if (k < -4)
        k = -4;
    if (k > 3)
        k = 3;
    return (int32_t)(2 * k + 1);
}

/* refinement group sums of z times the conjugate of its decision at the first-pass phase */
static void refine_sums(ldbm_cpr_word *word, int pol, int groups, const uint32_t *theta)
{
    int k;
    int n;

    for (k = 0; k < groups; k++) {
        ldbm_cplx sum = {0, 0};

        for (n = 8 * k; n < 8 * k + 8; n++) {
            ldbm_cplx z = word->sym[pol][n];
            int quadrant;
            int32_t c;
            int32_t s;
            ldbm_cplx y = derotate(z, theta[k], &quadrant, &c, &s);
            int32_t a_i = level_64qam(y.re);
            int32_t a_q = level_64qam(y.im);

            sum.re += z.re * a_i + z.im * a_q;
            sum.im += z.im * a_i - z.re * a_q;
        }
        word->refine_sum[pol][k] = sum;
    }
}

void ldbm_cpr_commit_now(ldbm_cpr *cpr, const ldbm_cpr_cfg *cfg)
{
    cpr->format = cfg->format;
    cpr->m1 = cfg->m1;
    cpr->prev.token = 0;
    cpr->cur.token = 0;
}

/* group sums of the distances at every test phase */
static void group_sums(ldbm_cpr_word *word, int syms)
{
    int pol;
    int b;
    int n;

    memset(word->group_sum, 0, sizeof(word->group_sum));
    for (b = 0; b < LDBM_PHASES; b++) {
        int32_t c;
        int32_t s;

        test_phase(b, &c, &s);
        for (pol = 0; pol < 2; pol++) {
            for (n = 0; n < syms; n++) {
                const ldbm_cplx *z = &word->sym[pol][n];
                ldbm_cplx u;
                ldbm_cplx a;
                int32_t e_re;
                int32_t e_im;

                u.re = (int32_t)ldbm_asr((int64_t)z->re * c + (int64_t)z->im * s + 64, 7);
                u.im = (int32_t)ldbm_asr((int64_t)z->im * c - (int64_t)z->re * s + 64, 7);
                a = ldbm_slice(u, word->format);
                e_re = ldbm_round((int64_t)u.re - a.re, error_shift[word->format], 7);
                e_im = ldbm_round((int64_t)u.im - a.im, error_shift[word->format], 7);
                word->group_sum[pol][n / 8][b] += (uint32_t)(e_re * e_re + e_im * e_im);
            }
        }
    }
}

static ldbm_cplx turn_quadrant(ldbm_cplx v, int quadrant)
{
    ldbm_cplx out = v;

    switch (quadrant) {
    case 1:
        out.re = v.im;
        out.im = -v.re;
        break;
    case 2:
        out.re = -v.re;
        out.im = -v.im;
        break;
    case 3:
        out.re = -v.im;
        out.im = v.re;
        break;
    default:
        break;
    }
    return out;
}

static ldbm_cplx return_quadrant(ldbm_cplx e, int quadrant)
{
    ldbm_cplx out = e;

    switch (quadrant) {
    case 1:
        out.re = -e.im;
        out.im = e.re;
        break;
    case 2:
        out.re = -e.re;
        out.im = -e.im;
        break;
    case 3:
        out.re = e.im;
        out.im = -e.re;
        break;
    default:
        break;
    }
    return out;
}

int ldbm_cpr_step(ldbm_cpr *cpr, const ldbm_cpr_cfg *cfg, const ldbm_cplx *x, const ldbm_cplx *y,
                  const ldbm_cplx *rot, int token, ldbm_cplx *x_out, ldbm_cplx *y_out, int *token_out,
                  ldbm_cplx *err_x, ldbm_cplx *err_y)
{
    static ldbm_cpr_word next;
    int syms = cpr->lanes / 2;
    int groups = syms / 8;
    int window;
    int pol;
    int k;

    /* input: format and group sums */
    if (token)
        cpr->format = cfg->format;
    next.valid = 1;
    next.token = token;
    next.format = cpr->format;
    memcpy(next.sym[0], x, sizeof(ldbm_cplx) * syms);
    memcpy(next.sym[1], y, sizeof(ldbm_cplx) * syms);
    memcpy(next.rot, rot, sizeof(ldbm_cplx) * cpr->upd);
    group_sums(&next, syms);

    if (!cpr->count) {
        cpr->cur = next;
        cpr->count = 1;
        return 0;
    }

    if (cpr->cur.token)
        cpr->m1 = cfg->m1;
    window = cpr->m1 + 1;
    if (window > cpr->lanes / 8)
        window = cpr->lanes / 8;

    for (pol = 0; pol < 2; pol++) {
        int index[LDBM_MAX_GROUPS];
        uint32_t theta[LDBM_MAX_GROUPS];
        uint32_t applied[LDBM_MAX_GROUPS];
        int prefix = 0;
        ldbm_cplx *out = pol ? y_out : x_out;
        ldbm_cplx *err = pol ? err_y : err_x;
        int n;

        /* window sums and argmin */
        for (k = 0; k < groups; k++) {
            uint32_t best = 0xffffffffu;
            int b;

            index[k] = 0;
            for (b = 0; b < LDBM_PHASES; b++) {
                uint32_t sum = 0;
                int j;

                for (j = k - (window - 1) / 2; j <= k - (window - 1) / 2 + window - 1; j++) {
                    const ldbm_cpr_word *word = &cpr->cur;
                    int g = j;

                    if (j < 0) {
                        word = &cpr->prev;
                        g = j + groups;
                    } else if (j >= groups) {
                        word = &next;
                        g = j - groups;
                    }
                    if (word->valid && word->format == cpr->cur.format)
                        sum += word->group_sum[pol][g][b];
                }
                if (sum < best) {
                    best = sum;
                    index[k] = b;
                }
            }
        }

        /* unwrap, slips and the frequency increment */
        cpr->slips[pol] = 0;
        if (!pol)
            cpr->ft_inc = 0;
        for (k = 0; k < groups; k++) {
            int previous = k ? index[k - 1] : cpr->last_index[pol];
            int delta = ((index[k] - previous + 16) & 31) - 16;
            int size = delta < 0 ? -delta : delta;
            int tested = k || cpr->first_step_done;

            if (tested && 512u * (uint32_t)size >= (uint32_t)cfg->slip_thresh)
                cpr->slips[pol]++;
            else if (tested)
                cpr->ft_inc += delta;
            prefix = (prefix + delta) & 127;
            theta[k] = (cpr->theta[pol] + 512u * (uint32_t)prefix) & 0xffffu;
        }
        cpr->slip_total[pol] += cpr->slips[pol];

        /* refinement over the groups of the window up to this word */
        refine_sums(&cpr->cur, pol, groups, theta);
        for (k = 0; k < groups; k++) {
            int64_t sum_re = 0;
            int64_t sum_im = 0;
            int j;

            for (j = k - (window - 1) / 2; j <= k - (window - 1) / 2 + window - 1 && j < groups; j++) {
                const ldbm_cpr_word *word = j < 0 ? &cpr->prev : &cpr->cur;
                int g = j < 0 ? j + groups : j;

                if (word->valid && word->format == cpr->cur.format) {
                    sum_re += word->refine_sum[pol][g].re;
                    sum_im += word->refine_sum[pol][g].im;
                }
            }
            applied[k] = theta[k];
            if (cpr->cur.format == 2)
                applied[k] = ldbm_cpr_refined(theta[k], ldbm_cpr_angle((int32_t)sum_re, (int32_t)sum_im));
            cpr->applied[pol][k] = applied[k];
        }

        /* derotation and the returned error */
        for (n = 0; n < syms; n++) {
            uint32_t angle = cfg->cpr_en ? applied[n / 8] : 0;
            int quadrant;
            int32_t c;
            int32_t s;

            out[n] = derotate(cpr->cur.sym[pol][n], angle, &quadrant, &c, &s);

            if (n >= cpr->upd_first && n < cpr->upd_first + cpr->upd) {
                ldbm_cplx a = ldbm_slice(out[n], cpr->cur.format);
                ldbm_cplx e;
                ldbm_cplx r;
                ldbm_cplx w;
                ldbm_cplx f = cpr->cur.rot[n - cpr->upd_first];

                e.re = a.re - out[n].re;
                e.im = a.im - out[n].im;
                r = return_quadrant(e, quadrant);
                w = ldbm_cround((int64_t)r.re * c - (int64_t)r.im * s, (int64_t)r.im * c + (int64_t)r.re * s, 11, 13);
                err[n - cpr->upd_first] = ldbm_cround((int64_t)w.re * f.re - (int64_t)w.im * f.im,
                                                      (int64_t)w.im * f.re + (int64_t)w.re * f.im, cpr->rot_shift, 12);
            }
        }

        cpr->theta[pol] = theta[groups - 1];
        cpr->last_index[pol] = index[groups - 1];
    }

    *token_out = cpr->cur.token;
    cpr->first_step_done = 1;
    cpr->prev = cpr->cur;
    cpr->cur = next;
    cpr->count++;
    return 1;
}
