#include <string.h>

#include "ldbm.h"

#define NL_PAD 2
#define FIR_PAD 12

static uint32_t unsigned_round(uint64_t value, int shift, uint32_t limit)
{
    uint64_t rounded = (value + ((uint64_t)1 << (shift - 1))) >> shift;

    return rounded > limit ? limit : (uint32_t)rounded;
}

void ldbm_sec_cfg_reset(ldbm_sec_cfg *cfg)
{
    memset(cfg, 0, sizeof(*cfg));
    cfg->bypass = 1;
    cfg->taps = 25;
    cfg->smooth = 512;
    cfg->coef_re[0] = 256;
}

void ldbm_dbp_cfg_reset(ldbm_dbp_cfg *cfg)
{
    int s;

    for (s = 0; s < LDBM_SECTIONS; s++)
        ldbm_sec_cfg_reset(&cfg->sec[s]);
}

int ldbm_sec_taps(int taps)
{
    int odd = taps | 1;

    if (odd < 5)
        return 5;
    if (odd > 25)
        return 25;
    return odd;
}

/* nonlinear operator */

void ldbm_nl_load(ldbm_nl *nl, const ldbm_sec_cfg *cfg)
{
    nl->gamma = cfg->bypass ? 0 : (cfg->gamma & 0xffff);
    nl->taylor2 = cfg->taylor2;
    if (cfg->smooth_en) {
        nl->c0 = (int32_t)(cfg->smooth & 0x3ff);
        nl->c1 = (int32_t)((cfg->smooth >> 10) & 0x3ff);
        nl->c2 = (int32_t)((cfg->smooth >> 20) & 0x3ff);
    } else {
        nl->c0 = 512;
        nl->c1 = 0;
        nl->c2 = 0;
    }
}

void ldbm_nl_init(ldbm_nl *nl, int lanes)
{
    ldbm_sec_cfg reset;

    nl->lanes = lanes;
    ldbm_lookahead_init(&nl->hold, lanes);
    ldbm_sec_cfg_reset(&reset);
    ldbm_nl_load(nl, &reset);
}

void ldbm_nl_commit_now(ldbm_nl *nl, const ldbm_sec_cfg *cfg)
{
    ldbm_nl_load(nl, cfg);
    ldbm_lookahead_drop_token(&nl->hold);
}

static uint32_t power_word(const ldbm_word *word, int lane)
{
    const ldbm_cplx *x = &word->x[lane];
    const ldbm_cplx *y = &word->y[lane];
    uint64_t power = (uint64_t)((int64_t)x->re * x->re + (int64_t)x->im * x->im +
                                (int64_t)y->re * y->re + (int64_t)y->im * y->im);

    return unsigned_round(power, 4, 65535);
}

static ldbm_cplx rotate(ldbm_cplx in, int64_t f, int64_t h)
{
    int64_t re = 2048 * (int64_t)in.re - h * in.re + f * in.im;
    int64_t im = 2048 * (int64_t)in.im - h * in.im - f * in.re;

    return ldbm_cround(re, im, 11, 10);
}

int ldbm_nl_step(ldbm_nl *nl, const ldbm_sec_cfg *cfg, const ldbm_word *in, ldbm_word *out)
{
    uint32_t power[LDBM_MAX_LANES + 2 * NL_PAD];
    const ldbm_word *cur = &nl->hold.cur;
    int lanes = nl->lanes;
    int lane;

    if (!nl->hold.count) {
        ldbm_lookahead_advance(&nl->hold, in);
        return 0;
    }

    if (cur->token)
        ldbm_nl_load(nl, cfg);

    /* power of the window */
    for (lane = 0; lane < NL_PAD; lane++) {
        power[lane] = power_word(&nl->hold.prev, lanes - NL_PAD + lane);
        power[lanes + NL_PAD + lane] = power_word(in, lane);
    }
    for (lane = 0; lane < lanes; lane++)
        power[NL_PAD + lane] = power_word(cur, lane);

    for (lane = 0; lane < lanes; lane++) {
        const uint32_t *p = &power[NL_PAD + lane];
        uint64_t sum = (uint64_t)nl->c0 * p[0] + (uint64_t)nl->c1 * (p[-1] + p[1]) +
                       (uint64_t)nl->c2 * (p[-2] + p[2]);
        uint32_t smoothed = unsigned_round(sum, 9, 65535);
        uint32_t phase = unsigned_round((uint64_t)nl->gamma * smoothed, 18, 4095);
        uint32_t second = nl->taylor2 ? unsigned_round((uint64_t)phase * phase, 12, 0xffffffffu) : 0;

        out->x[lane] = rotate(cur->x[lane], phase, second);
        out->y[lane] = rotate(cur->y[lane], phase, second);
    }

    out->valid = 1;
    out->token = cur->token;
    ldbm_lookahead_advance(&nl->hold, in);
    return 1;
}

/* dispersion FIR */

void ldbm_fir_load(ldbm_fir *fir, const ldbm_sec_cfg *cfg)
{
    int half = (ldbm_sec_taps(cfg->taps) - 1) / 2;
    int j;

    for (j = 0; j < LDBM_SEC_TAPS; j++) {
        int keep = !cfg->bypass && j <= half;
        fir->h_re[j] = keep ? cfg->coef_re[j] : 0;
        fir->h_im[j] = keep ? cfg->coef_im[j] : 0;
    }
    if (cfg->bypass)
        fir->h_re[0] = 256;
}

void ldbm_fir_init(ldbm_fir *fir, int lanes)
{
    ldbm_sec_cfg reset;

    fir->lanes = lanes;
    ldbm_lookahead_init(&fir->hold, lanes);
    ldbm_sec_cfg_reset(&reset);
    ldbm_fir_load(fir, &reset);
}

void ldbm_fir_commit_now(ldbm_fir *fir, const ldbm_sec_cfg *cfg)
{
    ldbm_fir_load(fir, cfg);
    ldbm_lookahead_drop_token(&fir->hold);
}

static void fir_lane(const ldbm_fir *fir, const ldbm_cplx *x, ldbm_cplx *y)
{
    int64_t acc_re = 0;
    int64_t acc_im = 0;
    int j;

    for (j = 0; j < LDBM_SEC_TAPS; j++) {
        int64_t s_re = j ? (int64_t)x[-j].re + x[j].re : x[0].re;
        int64_t s_im = j ? (int64_t)x[-j].im + x[j].im : x[0].im;

        acc_re += fir->h_re[j] * s_re - fir->h_im[j] * s_im;
        acc_im += fir->h_re[j] * s_im + fir->h_im[j] * s_re;
    }
    *y = ldbm_cround(acc_re, acc_im, 8, 10);
}

int ldbm_fir_step(ldbm_fir *fir, const ldbm_sec_cfg *cfg, const ldbm_word *in, ldbm_word *out)
{
    ldbm_cplx window_x[LDBM_MAX_LANES + 2 * FIR_PAD];
    ldbm_cplx window_y[LDBM_MAX_LANES + 2 * FIR_PAD];
    const ldbm_word *cur = &fir->hold.cur;
    int lanes = fir->lanes;
    int lane;

    if (!fir->hold.count) {
        ldbm_lookahead_advance(&fir->hold, in);
        return 0;
    }

    if (cur->token)
        ldbm_fir_load(fir, cfg);

    for (lane = 0; lane < FIR_PAD; lane++) {
        window_x[lane] = fir->hold.prev.x[lanes - FIR_PAD + lane];
        window_y[lane] = fir->hold.prev.y[lanes - FIR_PAD + lane];
        window_x[lanes + FIR_PAD + lane] = in->x[lane];
        window_y[lanes + FIR_PAD + lane] = in->y[lane];
    }
    for (lane = 0; lane < lanes; lane++) {
        window_x[FIR_PAD + lane] = cur->x[lane];
        window_y[FIR_PAD + lane] = cur->y[lane];
    }

    for (lane = 0; lane < lanes; lane++) {
        fir_lane(fir, &window_x[FIR_PAD + lane], &out->x[lane]);
        fir_lane(fir, &window_y[FIR_PAD + lane], &out->y[lane]);
    }

    out->valid = 1;
    out->token = cur->token;
    ldbm_lookahead_advance(&fir->hold, in);
    return 1;
}

/* chain of six sections */

void ldbm_dbp_init(ldbm_dbp *dbp, int lanes)
{
    int s;

    dbp->lanes = lanes;
    for (s = 0; s < LDBM_SECTIONS; s++) {
        ldbm_nl_init(&dbp->nl[s], lanes);
        ldbm_fir_init(&dbp->fir[s], lanes);
    }
}

int ldbm_dbp_step(ldbm_dbp *dbp, const ldbm_dbp_cfg *cfg, const ldbm_word *in, ldbm_word *out)
{
    ldbm_word stage_a;
    ldbm_word stage_b;
    int s;

    stage_a = *in;
    dbp->sections_out = 0;
    for (s = 0; s < LDBM_SECTIONS; s++) {
        if (!ldbm_nl_step(&dbp->nl[s], &cfg->sec[s], &stage_a, &stage_b))
            return 0;
        if (!ldbm_fir_step(&dbp->fir[s], &cfg->sec[s], &stage_b, &stage_a))
            return 0;
        dbp->section_out[s] = stage_a;
        dbp->sections_out = s + 1;
    }
    *out = stage_a;
    return 1;
}

void ldbm_dbp_commit_now(ldbm_dbp *dbp, const ldbm_dbp_cfg *cfg)
{
    int s;

    for (s = 0; s < LDBM_SECTIONS; s++) {
        ldbm_nl_commit_now(&dbp->nl[s], &cfg->sec[s]);
        ldbm_fir_commit_now(&dbp->fir[s], &cfg->sec[s]);
    }
}
