#include <string.h>

#include "ldbm.h"

#define WINDOW_BEFORE 11
#define WINDOW_AFTER 3
#define GAIN_MAX (((int64_t)1 << 28) - 1)
#define PHASE_MIN (-(int64_t)2047 * 65536)
#define PHASE_MAX ((int64_t)2047 * 65536 + 65535)

static int log2_of(int n)
{
    int bits = 0;

    while ((1 << bits) < n)
        bits++;
    return bits;
}

static int64_t clamp64(int64_t value, int64_t low, int64_t high)
{
    return value < low ? low : (value > high ? high : value);
}

void ldbm_ing_shadow_reset(ldbm_ing_shadow *shadow)
{
    int lane;

    memset(shadow, 0, sizeof(*shadow));
    for (lane = 0; lane < LDBM_ADC_LANES; lane++)
        shadow->coef[lane][3] = 1024;
}

void ldbm_ing_cfg_reset(ldbm_ing_cfg *cfg)
{
    memset(cfg, 0, sizeof(*cfg));
    cfg->dc_en = 1;
    cfg->iq_en = 1;
    cfg->dc_shift = 10;
    cfg->iq_shift = 12;
    cfg->clip_freeze = 4;
    cfg->log2_words = 6;
    cfg->los_thresh = 0x100;
    cfg->los_words = 64;
    cfg->host_gain[0] = cfg->host_gain[1] = 2048;
}

void ldbm_ingress_init(ldbm_ingress *ing, int lanes)
{
    int pol;

    memset(ing, 0, sizeof(*ing));
    ing->lanes = lanes;
    ing->log2_lanes = log2_of(lanes);
    ldbm_ing_shadow_reset(&ing->active);
    for (pol = 0; pol < 2; pol++)
        ing->gain_acc[pol] = (int64_t)2048 << 16;
}

void ldbm_ingress_commit_now(ldbm_ingress *ing, const ldbm_ing_shadow *shadow)
{
    ing->active = *shadow;
    ing->token_cur = 0;
}

int32_t ldbm_ingress_dc_readback(int64_t state)
{
    return ldbm_round(state, 16, 16);
}

static int is_clipped(int32_t sample)
{
    return sample == -128 || sample == 127;
}

/* clip counts, power window and loss of signal of one input word */
static int input_statistics(ldbm_ingress *ing, const ldbm_ing_cfg *cfg,
                            const int32_t raw[LDBM_ADC_LANES][LDBM_MAX_LANES], ldbm_ing_status *status)
{
    int total = 0;
    int lane;
    int k;

    if (ing->window_fill == 0) {
        ing->window_words = 1 << cfg->log2_words;
        memset(ing->power_sum, 0, sizeof(ing->power_sum));
    }

    for (k = 0; k < LDBM_ADC_LANES; k++) {
        status->clip[k] = 0;
        for (lane = 0; lane < ing->lanes; lane++) {
            status->clip[k] += is_clipped(raw[k][lane]);
            ing->power_sum[k] += (int64_t)raw[k][lane] * raw[k][lane];
        }
        total += status->clip[k];
    }

    status->power_ready = 0;
    if (++ing->window_fill == ing->window_words) {
        int shift = ing->log2_lanes + log2_of(ing->window_words) - 4;
        int low = 1;
        int needed = cfg->los_words ? cfg->los_words : 1;

        for (k = 0; k < LDBM_ADC_LANES; k++) {
            ing->power[k] = ldbm_round(ing->power_sum[k], shift, 32);
            low &= ing->power[k] < cfg->los_thresh;
        }
        if (low) {
            if (ing->low_windows < 65535)
                ing->low_windows++;
            if (ing->low_windows >= needed)
                ing->los = 1;
        } else {
            ing->low_windows = 0;
            ing->los = 0;
        }
        ing->window_fill = 0;
        status->power_ready = 1;
    }
    for (k = 0; k < LDBM_ADC_LANES; k++)
        status->power[k] = ing->power[k];
    status->los = ing->los;
    return total;
}

/* dc removal and the dc loop: the update of word m waits in the queue until word m + D_DC - 1
   arrives, and then runs under the settings of that clock */
static void remove_dc(ldbm_ingress *ing, const ldbm_ing_cfg *cfg,
                      const int32_t raw[LDBM_ADC_LANES][LDBM_MAX_LANES], int clip_total,
                      int32_t d[LDBM_ADC_LANES][LDBM_MAX_LANES])
{
    long word = ing->words;
    long from = word - (LDBM_DC_DELAY - 1);
    int lanes = ing->lanes;
    int k;
    int lane;

    for (k = 0; k < LDBM_ADC_LANES; k++) {
        int32_t mean = cfg->dc_en ? ldbm_round(ing->dc[k], 22, 32) : 0;
        int64_t sum = 0;

        for (lane = 0; lane < lanes; lane++) {
            d[k][lane] = 4 * raw[k][lane] - mean;
            sum += raw[k][lane];
        }
        ing->dc_sum[word % LDBM_HISTORY][k] = sum;
    }
    ing->dc_clip[word % LDBM_HISTORY] = clip_total > cfg->clip_freeze;

    if (from < 0)
        return;
    for (k = 0; k < LDBM_ADC_LANES; k++) {
        if (!ing->dc_clip[from % LDBM_HISTORY]) {
            int shift = cfg->dc_shift;
            ing->dc[k] += ing->dc_sum[from % LDBM_HISTORY][k] * ((int64_t)1 << (24 - ing->log2_lanes - shift)) -
                          ldbm_asr(ing->dc[k], shift);
        }
        ing->dc_after[from % LDBM_HISTORY][k] = ing->dc[k];
    }
}

static void skew_filter(const ldbm_ingress *ing, int32_t d_next[LDBM_ADC_LANES][LDBM_MAX_LANES],
                        int32_t f[LDBM_ADC_LANES][LDBM_MAX_LANES])
{
    int32_t window[LDBM_MAX_LANES + WINDOW_BEFORE + WINDOW_AFTER];
    int lanes = ing->lanes;
    int k;
    int lane;
    int j;

    for (k = 0; k < LDBM_ADC_LANES; k++) {
        for (lane = 0; lane < WINDOW_BEFORE; lane++)
            window[lane] = ing->d_prev[k][lanes - WINDOW_BEFORE + lane];
        for (lane = 0; lane < lanes; lane++)
            window[WINDOW_BEFORE + lane] = ing->d_cur[k][lane];
        for (lane = 0; lane < WINDOW_AFTER; lane++)
            window[WINDOW_BEFORE + lanes + lane] = d_next[k][lane];

        for (lane = 0; lane < lanes; lane++) {
            int64_t acc = 0;
            for (j = 0; j < LDBM_SKEW_TAPS; j++)
                acc += (int64_t)ing->active.coef[k][j] *
                       window[WINDOW_BEFORE + lane + 3 - j - ing->active.delay[k]];
            f[k][lane] = ldbm_round(acc, 8, 13);
        }
    }
}

/* with IQ_ADAPT clear the state is reloaded from the host registers in every clock */
static void reload_host(ldbm_ingress *ing, const ldbm_ing_cfg *cfg)
{
    int pol;

    if (cfg->iq_adapt)
        return;
    for (pol = 0; pol < 2; pol++) {
        ing->gain_acc[pol] = (int64_t)cfg->host_gain[pol] << 16;
        ing->phase_acc[pol] = ldbm_sext((uint64_t)cfg->host_phase[pol], 12) * 65536;
    }
}

void ldbm_ingress_idle(ldbm_ingress *ing, const ldbm_ing_cfg *cfg)
{
    reload_host(ing, cfg);
}

/* gram-schmidt correction and the iq loop */
static void correct_iq(ldbm_ingress *ing, const ldbm_ing_cfg *cfg, int32_t f[LDBM_ADC_LANES][LDBM_MAX_LANES],
                       ldbm_word *out)
{
    long word = ing->outputs;
    int pol;
    int lane;

    reload_host(ing, cfg);
    for (pol = 0; pol < 2; pol++) {
        ldbm_cplx *samples = pol ? out->y : out->x;
        int64_t gain_state;
        int64_t phase_state;
        int64_t gain;
        int64_t phase;
        int64_t sum_ii = 0;
        int64_t sum_qq = 0;
        int64_t sum_iq = 0;

        gain_state = ing->gain_acc[pol];
        phase_state = ing->phase_acc[pol];
        gain = cfg->iq_en ? ldbm_asr(gain_state, 16) : 2048;
        phase = cfg->iq_en ? ldbm_asr(phase_state, 16) : 0;

        for (lane = 0; lane < ing->lanes; lane++) {
            int64_t in_i = f[2 * pol][lane];
            int64_t in_q = f[2 * pol + 1][lane];
            int32_t ortho = ldbm_round(2048 * in_q - phase * in_i, 11, 14);

            samples[lane].re = ldbm_round(in_i, 2, 10);
            samples[lane].im = ldbm_round(gain * ortho, 13, 10);
            sum_ii += (int64_t)samples[lane].re * samples[lane].re;
            sum_qq += (int64_t)samples[lane].im * samples[lane].im;
            sum_iq += (int64_t)samples[lane].re * samples[lane].im;
        }

        /* every word forms a step, zero when its input word clipped too much */
        ing->gain_sum[word % LDBM_HISTORY][pol] = sum_ii - sum_qq;
        ing->phase_sum[word % LDBM_HISTORY][pol] = sum_iq;

        /* the step of word n - D_IQ + 1 is applied as word n passes, under the settings of that clock */
        if (cfg->iq_adapt && cfg->iq_en && word >= LDBM_IQ_DELAY - 1) {
            long from = (word - (LDBM_IQ_DELAY - 1)) % LDBM_HISTORY;
            int shift = ing->log2_lanes + ing->step_shift[from];
            int64_t gain_step = 0;
            int64_t phase_step = 0;

            if (!ing->step_frozen[from]) {
                gain_step = ldbm_round(ing->gain_sum[from][pol] * 8192, shift, 28);
                phase_step = ldbm_round(ing->phase_sum[from][pol] * 8192, shift, 28);
            }
            ing->gain_acc[pol] = clamp64(ing->gain_acc[pol] + gain_step, 0, GAIN_MAX);
            ing->phase_acc[pol] = clamp64(ing->phase_acc[pol] + phase_step, PHASE_MIN, PHASE_MAX);
        }
    }
    ing->step_frozen[word % LDBM_HISTORY] = ing->frozen_cur;
    ing->step_shift[word % LDBM_HISTORY] = cfg->iq_shift;
}

/* IQ_SHIFT of the clock in which output word n left, which its step takes */
void ldbm_ingress_iq_shift(ldbm_ingress *ing, long word, int shift)
{
    ing->step_shift[word % LDBM_HISTORY] = shift;
}

int ldbm_ingress_step(ldbm_ingress *ing, const ldbm_ing_cfg *cfg, const ldbm_ing_shadow *shadow,
                      const int32_t raw[LDBM_ADC_LANES][LDBM_MAX_LANES], int token, ldbm_word *out,
                      ldbm_ing_status *status)
{
    static int32_t d_next[LDBM_ADC_LANES][LDBM_MAX_LANES];
    static int32_t f[LDBM_ADC_LANES][LDBM_MAX_LANES];
    int clip_total;
    int produced = 0;

    clip_total = input_statistics(ing, cfg, raw, status);
    remove_dc(ing, cfg, raw, clip_total, d_next);

    if (ing->words > 0) {
        if (ing->token_cur)
            ing->active = *shadow;
        skew_filter(ing, d_next, f);
        correct_iq(ing, cfg, f, out);
        out->valid = 1;
        out->token = ing->token_cur;
        ing->outputs++;
        produced = 1;
    }

    memcpy(ing->d_prev, ing->d_cur, sizeof(ing->d_cur));
    memcpy(ing->d_cur, d_next, sizeof(d_next));
    ing->token_cur = token;
    ing->clip_total_cur = clip_total;
    ing->frozen_cur = clip_total > cfg->clip_freeze;
    ing->words++;
    return produced;
}
