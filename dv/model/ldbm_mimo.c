#include <string.h>

#include "ldbm.h"

#define BEFORE 7
#define AFTER 6
#define ACC_LIMIT ((1 << 23) - 1)
#define FILTER_XX 0
#define FILTER_XY 1
#define FILTER_YX 2
#define FILTER_YY 3

int ldbm_mimo_tap_count(int taps)
{
    int odd = taps | 1;

    if (odd < 7)
        return 7;
    return odd > LDBM_MIMO_TAPS ? LDBM_MIMO_TAPS : odd;
}

static void load_spike(ldbm_mimo *mimo)
{
    memset(mimo->acc_re, 0, sizeof(mimo->acc_re));
    memset(mimo->acc_im, 0, sizeof(mimo->acc_im));
    mimo->acc_re[FILTER_XX][LDBM_MIMO_CENTRE] = 8192 << 8;
    mimo->acc_re[FILTER_YY][LDBM_MIMO_CENTRE] = 8192 << 8;
}

static void load_taps(ldbm_mimo *mimo, const ldbm_mimo_cfg *cfg)
{
    int filter;
    int j;

    if (cfg->init_spike) {
        load_spike(mimo);
        return;
    }
    for (filter = 0; filter < 4; filter++)
        for (j = 0; j < LDBM_MIMO_TAPS; j++) {
            mimo->acc_re[filter][j] = mimo->host_re[filter][j] * 256;
            mimo->acc_im[filter][j] = mimo->host_im[filter][j] * 256;
        }
}

void ldbm_mimo_init(ldbm_mimo *mimo, int lanes)
{
    memset(mimo, 0, sizeof(*mimo));
    mimo->lanes = lanes;
    mimo->upd = lanes / 4 < LDBM_MIMO_MAX_UPD ? lanes / 4 : LDBM_MIMO_MAX_UPD;
    mimo->taps = LDBM_MIMO_TAPS;
    ldbm_lookahead_init(&mimo->hold, lanes);
    load_spike(mimo);
}

void ldbm_mimo_request_init(ldbm_mimo *mimo)
{
    mimo->init_pending = 1;
}

void ldbm_mimo_host_write(ldbm_mimo *mimo, int filter, int tap, uint32_t value)
{
    if (tap >= LDBM_MIMO_TAPS)
        return;
    mimo->host_re[filter][tap] = (int32_t)ldbm_sext(value & 0xffff, 16);
    mimo->host_im[filter][tap] = (int32_t)ldbm_sext(value >> 16, 16);
}

void ldbm_mimo_commit_now(ldbm_mimo *mimo, const ldbm_mimo_cfg *cfg)
{
    mimo->taps = ldbm_mimo_tap_count(cfg->taps);
    ldbm_lookahead_drop_token(&mimo->hold);
}

/* errors returned by the carrier phase recovery, one word per output word in order */
void ldbm_mimo_dd_error(ldbm_mimo *mimo, const ldbm_cplx *err_x, const ldbm_cplx *err_y)
{
    ldbm_mimo_row *row = &mimo->rows[mimo->dd_words % LDBM_MIMO_DEPTH];
    int k;

    for (k = 0; k < mimo->upd; k++) {
        row->dd[0][k].re = (int32_t)ldbm_sext((uint64_t)err_x[k].re, 12);
        row->dd[0][k].im = (int32_t)ldbm_sext((uint64_t)err_x[k].im, 12);
        row->dd[1][k].re = (int32_t)ldbm_sext((uint64_t)err_y[k].re, 12);
        row->dd[1][k].im = (int32_t)ldbm_sext((uint64_t)err_y[k].im, 12);
    }
    row->dd_valid = 1;
    mimo->dd_words++;
}

static int32_t saturate_acc(int64_t value)
{
    if (value > ACC_LIMIT)
        return ACC_LIMIT;
    if (value < -ACC_LIMIT)
        return -ACC_LIMIT;
    return (int32_t)value;
}

/* update from output word n, applied when the window of word n + D_UPD is formed */
static void apply_update(ldbm_mimo *mimo, const ldbm_mimo_cfg *cfg, long word)
{
    ldbm_mimo_row *row = &mimo->rows[word % LDBM_MIMO_DEPTH];
    ldbm_cplx error[2][LDBM_MIMO_MAX_UPD];
    int half = (mimo->taps - 1) / 2;
    int filter;
    int pol;
    int k;
    int j;

    if (cfg->mode != 1 && cfg->mode != 3)
        return;

    for (pol = 0; pol < 2; pol++) {
        for (k = 0; k < mimo->upd; k++) {
            if (cfg->mode == 3) {
                error[pol][k] = row->dd[pol][k];
            } else {
                ldbm_cplx z = row->z[pol][k];
                int64_t power = (int64_t)z.re * z.re + (int64_t)z.im * z.im;
                int64_t radius = ldbm_round((int64_t)cfg->cma_r2 - power, 8, 16);
                error[pol][k] = ldbm_cround(z.re * radius, z.im * radius, 10, 16);
            }
        }
    }

    for (filter = 0; filter < 4; filter++) {
        int out_pol = filter / 2;
        int in_pol = filter % 2;

        for (j = 0; j < LDBM_MIMO_TAPS; j++) {
            int64_t g_re = 0;
            int64_t g_im = 0;

            if (j - LDBM_MIMO_CENTRE > half || LDBM_MIMO_CENTRE - j > half) {
                mimo->acc_re[filter][j] = 0;
                mimo->acc_im[filter][j] = 0;
                continue;
            }
            for (k = 0; k < mimo->upd; k++) {
                ldbm_cplx e = error[out_pol][k];
                ldbm_cplx s = row->window[in_pol][BEFORE + 2 * k + LDBM_MIMO_CENTRE - j];
                g_re += (int64_t)e.re * s.re + (int64_t)e.im * s.im;
                g_im += (int64_t)e.im * s.re - (int64_t)e.re * s.im;
            }
            mimo->acc_re[filter][j] =
                saturate_acc((int64_t)mimo->acc_re[filter][j] + ldbm_round(g_re, cfg->mu_shift, 24));
            mimo->acc_im[filter][j] =
                saturate_acc((int64_t)mimo->acc_im[filter][j] + ldbm_round(g_im, cfg->mu_shift, 24));
        }
    }
}

int ldbm_mimo_step(ldbm_mimo *mimo, const ldbm_mimo_cfg *cfg, const ldbm_word *in, ldbm_cplx *x_out,
                   ldbm_cplx *y_out, int *token_out)
{
    ldbm_cplx window[2][LDBM_MAX_LANES + BEFORE + AFTER];
    const ldbm_word *cur = &mimo->hold.cur;
    long word = mimo->outputs;
    ldbm_mimo_row *row;
    int lanes = mimo->lanes;
    int syms = lanes / 2;
    int half;
    int pol;
    int lane;
    int k;
    int j;

    /* an init served at input word 0 forms no window, and the update from output word 0 is kept */
    if (!mimo->hold.count) {
        if (mimo->init_pending) {
            load_taps(mimo, cfg);
            mimo->init_pending = 0;
            mimo->first_update = 0;
        }
        ldbm_lookahead_advance(&mimo->hold, in);
        return 0;
    }

    /* taps and tap count in the clock that forms the window */
    if (cur->token)
        mimo->taps = ldbm_mimo_tap_count(cfg->taps);
    if (mimo->init_pending) {
        load_taps(mimo, cfg);
        mimo->init_pending = 0;
        mimo->first_update = word + 1;
    } else if (word - LDBM_MIMO_D_UPD >= mimo->first_update) {
        apply_update(mimo, cfg, word - LDBM_MIMO_D_UPD);
    }
    half = (mimo->taps - 1) / 2;

    for (lane = 0; lane < BEFORE; lane++) {
        window[0][lane] = mimo->hold.prev.x[lanes - BEFORE + lane];
        window[1][lane] = mimo->hold.prev.y[lanes - BEFORE + lane];
    }
    for (lane = 0; lane < lanes; lane++) {
        window[0][BEFORE + lane] = cur->x[lane];
        window[1][BEFORE + lane] = cur->y[lane];
    }
    for (lane = 0; lane < AFTER; lane++) {
        window[0][BEFORE + lanes + lane] = in->x[lane];
        window[1][BEFORE + lanes + lane] = in->y[lane];
    }

    /* butterfly */
    for (pol = 0; pol < 2; pol++) {
        ldbm_cplx *out = pol ? y_out : x_out;

        for (k = 0; k < syms; k++) {
            int64_t acc_re = 0;
            int64_t acc_im = 0;
            int in_pol;

            for (in_pol = 0; in_pol < 2; in_pol++) {
                int filter = 2 * pol + in_pol;

                for (j = 0; j < LDBM_MIMO_TAPS; j++) {
                    ldbm_cplx s = window[in_pol][BEFORE + 2 * k + LDBM_MIMO_CENTRE - j];
                    int64_t h_re;
                    int64_t h_im;

                    if (j - LDBM_MIMO_CENTRE > half || LDBM_MIMO_CENTRE - j > half)
                        continue;
                    h_re = ldbm_asr(mimo->acc_re[filter][j], 8);
                    h_im = ldbm_asr(mimo->acc_im[filter][j], 8);
                    acc_re += s.re * h_re - s.im * h_im;
                    acc_im += s.re * h_im + s.im * h_re;
                }
            }
            out[k] = ldbm_cround(acc_re, acc_im, 11, 12);
        }
    }

    /* update row of this output word */
    row = &mimo->rows[word % LDBM_MIMO_DEPTH];
    for (pol = 0; pol < 2; pol++) {
        for (lane = 0; lane < 2 * mimo->upd + 13; lane++)
            row->window[pol][lane] = window[pol][lane];
        for (k = 0; k < mimo->upd; k++)
            row->z[pol][k] = pol ? y_out[k] : x_out[k];
    }

    *token_out = cur->token;
    ldbm_lookahead_advance(&mimo->hold, in);
    mimo->outputs++;
    return 1;
}
