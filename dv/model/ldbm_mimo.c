#include <string.h>

#include "ldbm.h"

#define BEFORE 7
#define AFTER 6
#define ACC_LIMIT ((1 << 23) - 1)
#define FILTER_XX 0
#define FILTER_XY 1
#define FILTER_YX 2
#define FILTER_YY 3
#define ROW_STAGE 96
#define G1_STAGE 97

/* rings of the nominal constellations in output LSB² */
static const uint32_t ring_qpsk[] = {524288};
static const uint32_t ring_16qam[] = {131072, 655360, 1179648};
static const uint32_t thr_16qam[] = {343151, 898381};
static const uint32_t ring_64qam[] = {32768, 163840, 294912, 425984, 557056, 819200, 950272, 1212416, 1605632};
static const uint32_t thr_64qam[] = {85788, 224596, 357445, 489326, 681829, 883521, 1077358, 1402132};
static const uint32_t target_64qam[] = {216269, 321126, 425984, 530842, 635699, 845414, 950272, 1159987, 1474560};

/* weights of bin + on the odd and on the even tap positions, the even ones scaled by sqrt(2) */
static const int odd_weight[7][2] = {{0, -1}, {-1, 0}, {0, 1}, {1, 0}, {0, -1}, {-1, 0}, {0, 1}};
static const int even_weight[8][2] = {{1, -1}, {-1, -1}, {-1, 1}, {1, 1}, {1, -1}, {-1, -1}, {-1, 1}, {1, 1}};

int ldbm_mimo_tap_count(int taps)
{
    int odd = taps | 1;

    if (odd < 7)
        return 7;
    return odd > LDBM_MIMO_TAPS ? LDBM_MIMO_TAPS : odd;
}

static int ring_index(uint32_t power, int format)
{
    const uint32_t *thr = format == 1 ? thr_16qam : thr_64qam;
    int count = format == 1 ? 2 : format == 2 ? 8 : 0;
    int index = 0;
    int t;

    for (t = 0; t < count; t++)
        if (power >= thr[t])
            index++;
    return index;
}

uint32_t ldbm_mimo_ring(uint32_t power, int format)
{
    const uint32_t *ring = format == 1 ? ring_16qam : format == 2 ? ring_64qam : ring_qpsk;

    return ring[ring_index(power, format)];
}

/* radius-directed target of the decided ring */
uint32_t ldbm_mimo_target(uint32_t power, int format)
{
    if (format == 2)
        return target_64qam[ring_index(power, format)];
    if (format == 1)
        return (ldbm_mimo_ring(power, format) + 3u * LDBM_MIMO_R16 + 2u) / 4u;
    return ldbm_mimo_ring(power, format);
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
    mimo->format = cfg->format;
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

/* kind and radius of a row as taken in the clock after its output word leaves */
void ldbm_mimo_row_cfg(ldbm_mimo *mimo, long word, int mode, uint32_t r2)
{
    ldbm_mimo_row *row = &mimo->rows[word % LDBM_MIMO_DEPTH];

    row->radius_kind = mode == 2;
    row->r2 = r2;
}

/* output word n leaves: the token loads the active format from FORMAT of that clock, and the row takes the
   active format */
void ldbm_mimo_leave(ldbm_mimo *mimo, long word, int format)
{
    ldbm_mimo_row *row = &mimo->rows[word % LDBM_MIMO_DEPTH];

    if (row->token)
        mimo->format = format;
    row->format = mimo->format;
}

static int32_t saturate_acc(int64_t value)
{
    if (value > ACC_LIMIT)
        return ACC_LIMIT;
    if (value < -ACC_LIMIT)
        return -ACC_LIMIT;
    return (int32_t)value;
}

static int64_t sat16(int64_t value)
{
    return ldbm_sat(value, 16);
}

/* row of two filters scaled by a power of two so that its largest part has its top bit at 2^13 */
static void normalize_row(int64_t *s_re, int64_t *s_im, int first, int second)
{
    int64_t magnitude = 0;
    int filters[2];
    int top = 0;
    int shift;
    int i;

    filters[0] = first;
    filters[1] = second;
    for (i = 0; i < 2; i++) {
        magnitude |= s_re[filters[i]] < 0 ? ~s_re[filters[i]] : s_re[filters[i]];
        magnitude |= s_im[filters[i]] < 0 ? ~s_im[filters[i]] : s_im[filters[i]];
    }
    while (magnitude >> (top + 1))
        top++;
    shift = 13 - top;
    for (i = 0; i < 2; i++) {
        if (shift >= 0) {
            s_re[filters[i]] *= (int64_t)1 << shift;
            s_im[filters[i]] *= (int64_t)1 << shift;
        } else {
            s_re[filters[i]] = ldbm_asr(s_re[filters[i]], -shift);
            s_im[filters[i]] = ldbm_asr(s_im[filters[i]], -shift);
        }
    }
}

/* |det|² against THRESH times the product of the row energies, for one bin, on rows scaled to 15 bits */
static int singular_bin(const int64_t *v_re, const int64_t *v_im, int thresh)
{
    int64_t s_re[4];
    int64_t s_im[4];
    int64_t det_re;
    int64_t det_im;
    int64_t p_x;
    int64_t p_y;
    int64_t d_re;
    int64_t d_im;
    int64_t q;

    memcpy(s_re, v_re, sizeof(s_re));
    memcpy(s_im, v_im, sizeof(s_im));
    normalize_row(s_re, s_im, FILTER_XX, FILTER_XY);
    normalize_row(s_re, s_im, FILTER_YX, FILTER_YY);

    det_re = s_re[FILTER_XX] * s_re[FILTER_YY] - s_im[FILTER_XX] * s_im[FILTER_YY] -
             (s_re[FILTER_XY] * s_re[FILTER_YX] - s_im[FILTER_XY] * s_im[FILTER_YX]);
    det_im = s_re[FILTER_XX] * s_im[FILTER_YY] + s_im[FILTER_XX] * s_re[FILTER_YY] -
             (s_re[FILTER_XY] * s_im[FILTER_YX] + s_im[FILTER_XY] * s_re[FILTER_YX]);
    p_x = s_re[FILTER_XX] * s_re[FILTER_XX] + s_im[FILTER_XX] * s_im[FILTER_XX] +
          s_re[FILTER_XY] * s_re[FILTER_XY] + s_im[FILTER_XY] * s_im[FILTER_XY];
    p_y = s_re[FILTER_YX] * s_re[FILTER_YX] + s_im[FILTER_YX] * s_im[FILTER_YX] +
          s_re[FILTER_YY] * s_re[FILTER_YY] + s_im[FILTER_YY] * s_im[FILTER_YY];

    d_re = ldbm_asr(det_re, 15);
    d_im = ldbm_asr(det_im, 15);
    q = ((p_x >> 15) * (p_y >> 15)) >> 14;
    if (q > 65535)
        q = 65535;
    return 4 * (d_re * d_re + d_im * d_im) < (int64_t)thresh * q;
}

/* response of every filter at bin 0 and at bins + (sign 1) and - (sign -1), full width */
void ldbm_mimo_bin(const ldbm_mimo_snapshot *snap, int sign, int64_t *v_re, int64_t *v_im)
{
    int filter;
    int j;

    for (filter = 0; filter < 4; filter++) {
        const int32_t *re = snap->re[filter];
        const int32_t *im = snap->im[filter];
        int64_t e_re = 0;
        int64_t e_im = 0;
        int64_t o_re = 0;
        int64_t o_im = 0;

        if (sign == 0) {
            for (j = 0; j < LDBM_MIMO_TAPS; j++) {
                e_re += re[j];
                e_im += im[j];
            }
            v_re[filter] = e_re;
            v_im[filter] = e_im;
            continue;
        }

        /* bin - takes the conjugate weights */
        for (j = 1; j < LDBM_MIMO_TAPS; j += 2) {
            int w_re = odd_weight[j / 2][0];
            int w_im = sign * odd_weight[j / 2][1];

            e_re += (int64_t)re[j] * w_re - (int64_t)im[j] * w_im;
            e_im += (int64_t)re[j] * w_im + (int64_t)im[j] * w_re;
        }
        for (j = 0; j < LDBM_MIMO_TAPS; j += 2) {
            int w_re = even_weight[j / 2][0];
            int w_im = sign * even_weight[j / 2][1];

            o_re += (int64_t)re[j] * w_re - (int64_t)im[j] * w_im;
            o_im += (int64_t)re[j] * w_im + (int64_t)im[j] * w_re;
        }
        v_re[filter] = e_re + ldbm_asr(o_re * 23170, 15);
        v_im[filter] = e_im + ldbm_asr(o_im * 23170, 15);
    }
}

int ldbm_mimo_singular_bin(const ldbm_mimo_snapshot *snap, int sign, int thresh)
{
    int64_t s_re[4];
    int64_t s_im[4];

    ldbm_mimo_bin(snap, sign, s_re, s_im);
    return singular_bin(s_re, s_im, thresh);
}

/* all three bins of one snapshot at its own THRESH */
int ldbm_mimo_singular(const ldbm_mimo_snapshot *snap)
{
    return ldbm_mimo_singular_bin(snap, 0, snap->sing_thresh) || ldbm_mimo_singular_bin(snap, 1, snap->sing_thresh) ||
           ldbm_mimo_singular_bin(snap, -1, snap->sing_thresh);
}

/* +1 when the tap energy sits late, -1 when early, 0 when centred */
int ldbm_mimo_off_centre(const ldbm_mimo_snapshot *snap)
{
    int64_t total = 0;
    int64_t moment = 0;
    int j;

    for (j = 0; j < LDBM_MIMO_TAPS; j++) {
        int64_t energy = ((int64_t)snap->re[FILTER_XX][j] * snap->re[FILTER_XX][j] +
                          (int64_t)snap->im[FILTER_XX][j] * snap->im[FILTER_XX][j] +
                          (int64_t)snap->re[FILTER_YY][j] * snap->re[FILTER_YY][j] +
                          (int64_t)snap->im[FILTER_YY][j] * snap->im[FILTER_YY][j]) >>
                         16;

        total += energy;
        moment += (j - LDBM_MIMO_CENTRE) * energy;
    }
    if (8 * moment > (int64_t)snap->centre_thresh * total)
        return 1;
    if (-8 * moment > (int64_t)snap->centre_thresh * total)
        return -1;
    return 0;
}

static void take_snapshot(ldbm_mimo *mimo, const ldbm_mimo_cfg *cfg)
{
    ldbm_mimo_snapshot *snap = &mimo->snapshot[mimo->inputs % LDBM_MIMO_SNAPSHOTS];
    ldbm_mimo_snapshot *late;
    int filter;
    int j;

    for (filter = 0; filter < 4; filter++)
        for (j = 0; j < LDBM_MIMO_TAPS; j++) {
            snap->re[filter][j] = (int32_t)ldbm_asr(mimo->acc_re[filter][j], 8);
            snap->im[filter][j] = (int32_t)ldbm_asr(mimo->acc_im[filter][j], 8);
        }

    /* centering settings go with the snapshot taken 11 valid words earlier, the THRESH of bin 0 with the one of 13
       and that of bins + and - with the one of 15 */
    if (mimo->inputs >= LDBM_MIMO_THRESH_DELAY) {
        late = &mimo->snapshot[(mimo->inputs - LDBM_MIMO_THRESH_DELAY) % LDBM_MIMO_SNAPSHOTS];
        late->centre_thresh = cfg->centre_thresh;
        late->centre_en = cfg->centre_en;
    }
    if (mimo->inputs >= LDBM_MIMO_DC_THRESH_DELAY)
        mimo->snapshot[(mimo->inputs - LDBM_MIMO_DC_THRESH_DELAY) % LDBM_MIMO_SNAPSHOTS].sing_thresh = cfg->sing_thresh;
    if (mimo->inputs >= LDBM_MIMO_BIN_THRESH_DELAY)
        mimo->snapshot[(mimo->inputs - LDBM_MIMO_BIN_THRESH_DELAY) % LDBM_MIMO_SNAPSHOTS].bin_thresh = cfg->sing_thresh;
}

static void shift_taps(ldbm_mimo *mimo, int step)
{
    int filter;
    int j;

    for (filter = 0; filter < 4; filter++) {
        int32_t re[LDBM_MIMO_TAPS];
        int32_t im[LDBM_MIMO_TAPS];

        for (j = 0; j < LDBM_MIMO_TAPS; j++) {
            int from = j + step;
            int inside = from >= 0 && from < LDBM_MIMO_TAPS;

            re[j] = inside ? mimo->acc_re[filter][from] : 0;
            im[j] = inside ? mimo->acc_im[filter][from] : 0;
        }
        memcpy(mimo->acc_re[filter], re, sizeof(re));
        memcpy(mimo->acc_im[filter], im, sizeof(im));
    }
}

static void restart_y_row(ldbm_mimo *mimo)
{
    int j;

    for (j = 0; j < LDBM_MIMO_TAPS; j++) {
        int mirror = LDBM_MIMO_TAPS - 1 - j;

        mimo->acc_re[FILTER_YX][j] = -mimo->acc_re[FILTER_XY][mirror];
        mimo->acc_im[FILTER_YX][j] = mimo->acc_im[FILTER_XY][mirror];
        mimo->acc_re[FILTER_YY][j] = mimo->acc_re[FILTER_XX][mirror];
        mimo->acc_im[FILTER_YY][j] = -mimo->acc_im[FILTER_XX][mirror];
    }
}

/* check in a clock whose update is not discarded: centering of the snapshot taken 14 valid words ago, bin 0 of the
   one taken 16 words ago, bins + and - of the one taken 18 words ago */
static int tap_check(ldbm_mimo *mimo, int mode)
{
    const ldbm_mimo_snapshot *snap =
        &mimo->snapshot[(mimo->inputs - LDBM_MIMO_CHECK_DELAY) % LDBM_MIMO_SNAPSHOTS];
    const ldbm_mimo_snapshot *dc =
        &mimo->snapshot[(mimo->inputs - LDBM_MIMO_DC_DELAY) % LDBM_MIMO_SNAPSHOTS];
    const ldbm_mimo_snapshot *early =
        &mimo->snapshot[(mimo->inputs - LDBM_MIMO_BIN_DELAY) % LDBM_MIMO_SNAPSHOTS];
    int side;

    if (mode == 1 && (ldbm_mimo_singular_bin(dc, 0, dc->sing_thresh) ||
                      ldbm_mimo_singular_bin(early, 1, early->bin_thresh) ||
                      ldbm_mimo_singular_bin(early, -1, early->bin_thresh))) {
        restart_y_row(mimo);
        mimo->restarts++;
        return LDBM_MIMO_RESTART;
    }
    if ((mode == 1 || mode == 2) && snap->centre_en) {
        side = ldbm_mimo_off_centre(snap);
        if (side > 0) {
            shift_taps(mimo, 2);
            mimo->drops++;
            return LDBM_MIMO_DROP;
        }
        if (side < 0) {
            shift_taps(mimo, -2);
            mimo->repeats++;
            return LDBM_MIMO_REPEAT;
        }
    }
    return 0;
}

static ldbm_cplx row_error(const ldbm_mimo_row *row, int pol, int k)
{
    ldbm_cplx z = row->z[pol][k];
    int64_t power = (int64_t)z.re * z.re + (int64_t)z.im * z.im;
    uint32_t radius = row->radius_kind ? ldbm_mimo_target((uint32_t)power, row->format) : row->r2;
    int64_t distance = ldbm_round((int64_t)radius - power, 8, 16);

    if (row->radius_kind && row->format == 2 && power >= LDBM_MIMO_CUT64)
        distance = 0;
    if (row->radius_kind && row->format == 1 && power >= LDBM_MIMO_CUT16)
        distance = LDBM_MIMO_PULL16;

    return ldbm_cround(z.re * distance, z.im * distance, 10, 16);
}

/* update from output word n, applied when the window of word n + D_UPD is formed */
static void apply_update(ldbm_mimo *mimo, long word)
{
    ldbm_mimo_row *row = &mimo->rows[word % LDBM_MIMO_DEPTH];
    ldbm_cplx error[2][LDBM_MIMO_MAX_UPD];
    int half = (mimo->taps - 1) / 2;
    int filter;
    int pol;
    int k;
    int j;

    if (row->mode == 0 || (row->mode == 1 && row->radius_kind) || (row->mode == 2 && !row->radius_kind))
        return;

    for (pol = 0; pol < 2; pol++)
        for (k = 0; k < mimo->upd; k++)
            error[pol][k] = row->mode == 3 ? row->dd[pol][k] : row_error(row, pol, k);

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
                saturate_acc((int64_t)mimo->acc_re[filter][j] + ldbm_round(g_re, row->mu_shift, 24));
            mimo->acc_im[filter][j] =
                saturate_acc((int64_t)mimo->acc_im[filter][j] + ldbm_round(g_im, row->mu_shift, 24));
        }
    }
}

/* settings that the update stages take from the current valid word */
static void take_stage_settings(ldbm_mimo *mimo, const ldbm_mimo_cfg *cfg)
{
    if (mimo->inputs >= ROW_STAGE)
        mimo->rows[(mimo->inputs - ROW_STAGE) % LDBM_MIMO_DEPTH].mode = cfg->mode;
    if (mimo->inputs >= G1_STAGE)
        mimo->rows[(mimo->inputs - G1_STAGE) % LDBM_MIMO_DEPTH].mu_shift = cfg->mu_shift;
}

/* end of a clock: the actions of this clock leave as registered pulses in the next one, and the register
   block counts those pulses at the edge that ends their clock */
void ldbm_mimo_clock(ldbm_mimo *mimo)
{
    int event;

    for (event = 0; event < 3; event++)
        if (mimo->pulses & (1 << event))
            mimo->counter[event]++;
    mimo->pulses = mimo->taken;
    mimo->taken = 0;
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

    mimo->events = 0;
    take_snapshot(mimo, cfg);
    take_stage_settings(mimo, cfg);

    /* an init served at input word 0 forms no window, and the update from output word 0 is kept */
    if (!mimo->hold.count) {
        if (mimo->init_pending) {
            load_taps(mimo, cfg);
            mimo->init_pending = 0;
            mimo->first_update = 0;
        }
        ldbm_lookahead_advance(&mimo->hold, in);
        mimo->inputs++;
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
        /* a check that acts replaces the update and discards those in flight */
        mimo->events = tap_check(mimo, mimo->rows[(word - LDBM_MIMO_D_UPD) % LDBM_MIMO_DEPTH].mode);
        mimo->taken |= mimo->events;
        if (mimo->events)
            mimo->first_update = word + 1;
        else
            apply_update(mimo, word - LDBM_MIMO_D_UPD);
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

    /* update row of this output word, its kind and radius taken from this word's settings, its format when
       the word leaves */
    row = &mimo->rows[word % LDBM_MIMO_DEPTH];
    for (pol = 0; pol < 2; pol++) {
        for (lane = 0; lane < 2 * mimo->upd + 13; lane++)
            row->window[pol][lane] = window[pol][lane];
        for (k = 0; k < mimo->upd; k++)
            row->z[pol][k] = pol ? y_out[k] : x_out[k];
    }
    row->radius_kind = cfg->mode == 2;
    row->r2 = cfg->cma_r2;
    row->token = cur->token;

    *token_out = cur->token;
    ldbm_lookahead_advance(&mimo->hold, in);
    mimo->outputs++;
    mimo->inputs++;
    return 1;
}
