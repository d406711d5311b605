#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "svdpi.h"

#include "ldbm.h"

#ifdef __cplusplus
extern "C" {
#endif

static FILE *record_file;
static int record_label;

int ldbm_dpi_record_open(const char *path)
{
    if (record_file)
        fclose(record_file);
    record_file = fopen(path, "w");
    return record_file ? 0 : -1;
}

void ldbm_dpi_record_label(int label)
{
    record_label = label;
}

void ldbm_dpi_record_close(void)
{
    if (record_file)
        fclose(record_file);
    record_file = NULL;
}

static void record_values(const char *tag, int n, const ldbm_cplx *values)
{
    int i;

    fprintf(record_file, "%s %d %d", tag, record_label, n);
    for (i = 0; i < n; i++)
        fprintf(record_file, " %d %d", (int)values[i].re, (int)values[i].im);
    fputc('\n', record_file);
}

static void unpack_word(const svBitVecVal *bus, int lanes, int width, ldbm_cplx *out)
{
    ldbm_unpack_bus((const uint32_t *)bus, lanes, width, out);
}

static void pack_word(const ldbm_cplx *in, int lanes, int width, svBitVecVal *bus)
{
    ldbm_pack_bus(in, lanes, width, (uint32_t *)bus);
}

/* forward and inverse FFT */

void *ldbm_dpi_fft_new(int lanes)
{
    ldbm_fft *fft = (ldbm_fft *)malloc(sizeof(ldbm_fft));

    ldbm_fft_init(fft, lanes);
    return fft;
}

int ldbm_dpi_fft_step(void *handle, const svBitVecVal *word, int token, svBitVecVal *bins0_half0,
                      svBitVecVal *bins1_half0, svBitVecVal *bins0_half1, svBitVecVal *bins1_half1,
                      int *token_out)
{
    ldbm_fft *fft = (ldbm_fft *)handle;
    ldbm_cplx in[LDBM_MAX_LANES];
    ldbm_cplx bins[LDBM_MAX_N];
    ldbm_cplx out[LDBM_MAX_LANES];
    int lanes = fft->lanes;

    unpack_word(word, lanes, 10, in);
    if (!ldbm_fft_step(fft, in, token, bins, token_out))
        return 0;

    ldbm_fft_bin_word(bins, lanes, 0, 0, out);
    pack_word(out, lanes, 16, bins0_half0);
    ldbm_fft_bin_word(bins, lanes, 0, 1, out);
    pack_word(out, lanes, 16, bins1_half0);
    ldbm_fft_bin_word(bins, lanes, 1, 0, out);
    pack_word(out, lanes, 16, bins0_half1);
    ldbm_fft_bin_word(bins, lanes, 1, 1, out);
    pack_word(out, lanes, 16, bins1_half1);

    if (record_file) {
        record_values("FX", 4 * lanes, fft->block);
        record_values("FB", 4 * lanes, bins);
    }
    return 1;
}

void ldbm_dpi_ifft(int lanes, const svBitVecVal *bins0_half0, const svBitVecVal *bins1_half0,
                   const svBitVecVal *bins0_half1, const svBitVecVal *bins1_half1, svBitVecVal *word0,
                   svBitVecVal *word1)
{
    ldbm_cplx bins[LDBM_MAX_N];
    ldbm_cplx word[LDBM_MAX_LANES];
    ldbm_cplx y[2 * LDBM_MAX_LANES];

    unpack_word(bins0_half0, lanes, 16, word);
    ldbm_fft_bin_unword(word, lanes, 0, 0, bins);
    unpack_word(bins1_half0, lanes, 16, word);
    ldbm_fft_bin_unword(word, lanes, 0, 1, bins);
    unpack_word(bins0_half1, lanes, 16, word);
    ldbm_fft_bin_unword(word, lanes, 1, 0, bins);
    unpack_word(bins1_half1, lanes, 16, word);
    ldbm_fft_bin_unword(word, lanes, 1, 1, bins);

    ldbm_ifft_block(4 * lanes, bins, y);
    pack_word(y, lanes, 10, word0);
    pack_word(y + lanes, lanes, 10, word1);

    if (record_file) {
        record_values("IB", 4 * lanes, bins);
        record_values("IY", 2 * lanes, y);
    }
}

/* back-propagation chain */

typedef struct {
    ldbm_dbp dbp;
    ldbm_dbp_cfg cfg;
} dpi_dbp;

void *ldbm_dpi_dbp_new(int lanes)
{
    dpi_dbp *unit = (dpi_dbp *)malloc(sizeof(dpi_dbp));

    ldbm_dbp_init(&unit->dbp, lanes);
    ldbm_dbp_cfg_reset(&unit->cfg);
    return unit;
}

void ldbm_dpi_dbp_shadow(void *handle, const svBitVecVal *bypass, const svBitVecVal *taylor2,
                         const svBitVecVal *smooth_en, const svBitVecVal *taps, const svBitVecVal *gamma,
                         const svBitVecVal *smooth, const svBitVecVal *coef)
{
    dpi_dbp *unit = (dpi_dbp *)handle;
    int s;
    int j;

    for (s = 0; s < LDBM_SECTIONS; s++) {
        ldbm_sec_cfg *sec = &unit->cfg.sec[s];
        sec->bypass = (int)ldbm_get_bits((const uint32_t *)bypass, s, 1);
        sec->taylor2 = (int)ldbm_get_bits((const uint32_t *)taylor2, s, 1);
        sec->smooth_en = (int)ldbm_get_bits((const uint32_t *)smooth_en, s, 1);
        sec->taps = (int)ldbm_get_bits((const uint32_t *)taps, 5 * s, 5);
        sec->gamma = (uint32_t)ldbm_get_bits((const uint32_t *)gamma, 16 * s, 16);
        sec->smooth = (uint32_t)ldbm_get_bits((const uint32_t *)smooth, 30 * s, 30);
        for (j = 0; j < LDBM_SEC_TAPS; j++) {
            int lsb = 20 * (LDBM_SEC_TAPS * s + j);
            sec->coef_re[j] = (int32_t)ldbm_sext(ldbm_get_bits((const uint32_t *)coef, lsb, 10), 10);
            sec->coef_im[j] = (int32_t)ldbm_sext(ldbm_get_bits((const uint32_t *)coef, lsb + 10, 10), 10);
        }
    }
}

int ldbm_dpi_dbp_step(void *handle, const svBitVecVal *x_in, const svBitVecVal *y_in, int token_in,
                      svBitVecVal *x_out, svBitVecVal *y_out, int *token_out)
{
    dpi_dbp *unit = (dpi_dbp *)handle;
    int lanes = unit->dbp.lanes;
    static ldbm_word in;
    static ldbm_word out;

    unpack_word(x_in, lanes, 10, in.x);
    unpack_word(y_in, lanes, 10, in.y);
    in.valid = 1;
    in.token = token_in;
    if (!ldbm_dbp_step(&unit->dbp, &unit->cfg, &in, &out))
        return 0;
    pack_word(out.x, lanes, 10, x_out);
    pack_word(out.y, lanes, 10, y_out);
    *token_out = out.token;
    return 1;
}

void ldbm_dpi_dbp_commit_now(void *handle)
{
    dpi_dbp *unit = (dpi_dbp *)handle;

    ldbm_dbp_commit_now(&unit->dbp, &unit->cfg);
}

/* sample ingress */

typedef struct {
    ldbm_ingress ing;
    ldbm_ing_cfg cfg;
    ldbm_ing_shadow shadow;
} dpi_ingress;

void *ldbm_dpi_ing_new(int lanes)
{
    dpi_ingress *unit = (dpi_ingress *)malloc(sizeof(dpi_ingress));

    ldbm_ingress_init(&unit->ing, lanes);
    ldbm_ing_cfg_reset(&unit->cfg);
    ldbm_ing_shadow_reset(&unit->shadow);
    return unit;
}

void ldbm_dpi_ing_cfg(void *handle, int dc_en, int iq_en, int iq_adapt, int dc_shift, int iq_shift,
                      int clip_freeze, int log2_words, int los_thresh, int los_words,
                      const svBitVecVal *host_x, const svBitVecVal *host_y)
{
    dpi_ingress *unit = (dpi_ingress *)handle;
    ldbm_ing_cfg *cfg = &unit->cfg;

    cfg->dc_en = dc_en;
    cfg->iq_en = iq_en;
    cfg->iq_adapt = iq_adapt;
    cfg->dc_shift = dc_shift;
    cfg->iq_shift = iq_shift;
    cfg->clip_freeze = clip_freeze;
    cfg->log2_words = log2_words;
    cfg->los_thresh = los_thresh;
    cfg->los_words = los_words;
    cfg->host_gain[0] = (int)ldbm_get_bits((const uint32_t *)host_x, 0, 12);
    cfg->host_phase[0] = (int)ldbm_get_bits((const uint32_t *)host_x, 16, 12);
    cfg->host_gain[1] = (int)ldbm_get_bits((const uint32_t *)host_y, 0, 12);
    cfg->host_phase[1] = (int)ldbm_get_bits((const uint32_t *)host_y, 16, 12);
}

void ldbm_dpi_ing_shadow(void *handle, const svBitVecVal *skew_int, const svBitVecVal *skew_coef)
{
    dpi_ingress *unit = (dpi_ingress *)handle;
    int k;
    int j;

    for (k = 0; k < LDBM_ADC_LANES; k++) {
        unit->shadow.delay[k] = (int)ldbm_get_bits((const uint32_t *)skew_int, 4 * k, 3);
        for (j = 0; j < LDBM_SKEW_TAPS; j++)
            unit->shadow.coef[k][j] =
                (int32_t)ldbm_sext(ldbm_get_bits((const uint32_t *)skew_coef, 12 * (8 * k + j), 12), 12);
    }
}

int ldbm_dpi_ing_step(void *handle, const svBitVecVal *xi, const svBitVecVal *xq, const svBitVecVal *yi,
                      const svBitVecVal *yq, int token, svBitVecVal *x_out, svBitVecVal *y_out,
                      int *token_out, int *clip, int *power_ready, svBitVecVal *power, int *los)
{
    dpi_ingress *unit = (dpi_ingress *)handle;
    static int32_t raw[LDBM_ADC_LANES][LDBM_MAX_LANES];
    static ldbm_word out;
    const svBitVecVal *buses[LDBM_ADC_LANES];
    ldbm_ing_status status;
    int lanes = unit->ing.lanes;
    int produced;
    int k;
    int lane;

    buses[0] = xi;
    buses[1] = xq;
    buses[2] = yi;
    buses[3] = yq;
    for (k = 0; k < LDBM_ADC_LANES; k++)
        for (lane = 0; lane < lanes; lane++)
            raw[k][lane] = (int32_t)ldbm_sext(ldbm_get_bits((const uint32_t *)buses[k], 8 * lane, 8), 8);

    produced = ldbm_ingress_step(&unit->ing, &unit->cfg, &unit->shadow, raw, token, &out, &status);
    for (k = 0; k < LDBM_ADC_LANES; k++) {
        clip[k] = status.clip[k];
        ldbm_put_bits((uint32_t *)power, 20 * k, 20, (uint64_t)status.power[k]);
    }
    *power_ready = status.power_ready;
    *los = status.los;
    if (produced) {
        pack_word(out.x, lanes, 10, x_out);
        pack_word(out.y, lanes, 10, y_out);
        *token_out = out.token;
    }
    return produced;
}

/* a clock without a word under the settings of the last ldbm_dpi_ing_cfg */
void ldbm_dpi_ing_idle(void *handle)
{
    dpi_ingress *unit = (dpi_ingress *)handle;

    ldbm_ingress_idle(&unit->ing, &unit->cfg);
}

void ldbm_dpi_ing_iq_shift(void *handle, int word, int shift)
{
    ldbm_ingress_iq_shift(&((dpi_ingress *)handle)->ing, word, shift & 15);
}

void ldbm_dpi_ing_commit_now(void *handle)
{
    dpi_ingress *unit = (dpi_ingress *)handle;

    ldbm_ingress_commit_now(&unit->ing, &unit->shadow);
}

/* dc readback after the update from the word that lies back words before the last one */
void ldbm_dpi_ing_dc(void *handle, int back, svBitVecVal *dc)
{
    dpi_ingress *unit = (dpi_ingress *)handle;
    long word = unit->ing.words - 1 - back;
    int k;

    for (k = 0; k < LDBM_ADC_LANES; k++) {
        int64_t state = word >= 0 ? unit->ing.dc_after[word % LDBM_HISTORY][k] : 0;
        ldbm_put_bits((uint32_t *)dc, 16 * k, 16, (uint64_t)(int64_t)ldbm_ingress_dc_readback(state));
    }
}

/* bulk cd compensator */

typedef struct {
    ldbm_cd cd;
    ldbm_cd_shadow shadow;
} dpi_cd;

void *ldbm_dpi_cd_new(int lanes)
{
    dpi_cd *unit = (dpi_cd *)malloc(sizeof(dpi_cd));

    ldbm_cd_init(&unit->cd, lanes);
    unit->shadow.trim = 0;
    unit->shadow.edge = 2 * lanes;
    return unit;
}

void ldbm_dpi_cd_shadow(void *handle, const svBitVecVal *trim, const svBitVecVal *edge)
{
    dpi_cd *unit = (dpi_cd *)handle;

    unit->shadow.trim = (int)ldbm_sext(ldbm_get_bits((const uint32_t *)trim, 0, 5), 5);
    unit->shadow.edge = (int)ldbm_get_bits((const uint32_t *)edge, 0, 11);
}

void ldbm_dpi_cd_gen_start(void *handle)
{
    ldbm_cd_gen_start(&((dpi_cd *)handle)->cd);
}

void ldbm_dpi_cd_gen_done(void *handle, int disp)
{
    ldbm_cd_gen_done(&((dpi_cd *)handle)->cd, disp);
}

void ldbm_dpi_cd_commit_now(void *handle)
{
    dpi_cd *unit = (dpi_cd *)handle;

    ldbm_cd_commit_now(&unit->cd, &unit->shadow);
}

int ldbm_dpi_cd_select(void *handle)
{
    return ((dpi_cd *)handle)->cd.select;
}

/* clock tone band of one clock of a block, slot s holding X(k1) low and X(k2) high */
static void pack_band(const ldbm_cplx *bins, int lanes, int half, svBitVecVal *band)
{
    ldbm_cplx pair[2 * LDBM_MAX_BAND];
    int n = 4 * lanes;
    int slot;

    for (slot = 0; slot < lanes / 8; slot++) {
        int delta = -lanes / 8 + 2 * slot + half;
        pair[2 * slot] = bins[(n - lanes + delta) % n];
        pair[2 * slot + 1] = bins[lanes + delta];
    }
    pack_word(pair, lanes / 4, 16, band);
}

int ldbm_dpi_cd_step(void *handle, const svBitVecVal *x_in, const svBitVecVal *y_in, int token_in,
                     svBitVecVal *x0, svBitVecVal *y0, svBitVecVal *x1, svBitVecVal *y1, int *token_out,
                     svBitVecVal *band_x0, svBitVecVal *band_y0, svBitVecVal *band_x1, svBitVecVal *band_y1)
{
    dpi_cd *unit = (dpi_cd *)handle;
    int lanes = unit->cd.lanes;
    static ldbm_word in;
    static ldbm_word out[2];
    static ldbm_cplx bins_x[LDBM_MAX_N];
    static ldbm_cplx bins_y[LDBM_MAX_N];

    unpack_word(x_in, lanes, 10, in.x);
    unpack_word(y_in, lanes, 10, in.y);
    in.valid = 1;
    in.token = token_in;
    if (!ldbm_cd_step(&unit->cd, &unit->shadow, &in, out, bins_x, bins_y))
        return 0;
    pack_word(out[0].x, lanes, 10, x0);
    pack_word(out[0].y, lanes, 10, y0);
    pack_word(out[1].x, lanes, 10, x1);
    pack_word(out[1].y, lanes, 10, y1);
    pack_band(bins_x, lanes, 0, band_x0);
    pack_band(bins_y, lanes, 0, band_y0);
    pack_band(bins_x, lanes, 1, band_x1);
    pack_band(bins_y, lanes, 1, band_y1);
    *token_out = out[0].token;
    return 2;
}

/* carrier phase recovery */

typedef struct {
    ldbm_cpr cpr;
    ldbm_cpr_cfg cfg;
} dpi_cpr;

void *ldbm_dpi_cpr_new(int lanes, int upd)
{
    dpi_cpr *unit = (dpi_cpr *)malloc(sizeof(dpi_cpr));

    ldbm_cpr_init(&unit->cpr, lanes, upd, 0, 11);
    unit->cfg.cpr_en = 0;
    unit->cfg.format = 0;
    unit->cfg.m1 = 7;
    unit->cfg.slip_thresh = 0x1c00;
    return unit;
}

void ldbm_dpi_cpr_slip_thresh(void *handle, int thresh)
{
    ((dpi_cpr *)handle)->cfg.slip_thresh = thresh & 0xffff;
}

/* slips of the last output word of one polarization */
int ldbm_dpi_cpr_slips(void *handle, int pol)
{
    return ((dpi_cpr *)handle)->cpr.slips[pol];
}

void ldbm_dpi_cpr_cfg(void *handle, int cpr_en, int format, int m1)
{
    dpi_cpr *unit = (dpi_cpr *)handle;

    unit->cfg.cpr_en = cpr_en;
    unit->cfg.format = format;
    unit->cfg.m1 = m1;
}

int ldbm_dpi_cpr_step(void *handle, const svBitVecVal *x_in, const svBitVecVal *y_in, const svBitVecVal *rot_in,
                      int token_in, svBitVecVal *x_out, svBitVecVal *y_out, int *token_out, svBitVecVal *err_x,
                      svBitVecVal *err_y)
{
    dpi_cpr *unit = (dpi_cpr *)handle;
    int syms = unit->cpr.lanes / 2;
    int upd = unit->cpr.upd;
    ldbm_cplx x[LDBM_MAX_SYMS];
    ldbm_cplx y[LDBM_MAX_SYMS];
    ldbm_cplx rot[LDBM_MAX_UPD];
    ldbm_cplx out_x[LDBM_MAX_SYMS];
    ldbm_cplx out_y[LDBM_MAX_SYMS];
    ldbm_cplx ex[LDBM_MAX_UPD];
    ldbm_cplx ey[LDBM_MAX_UPD];

    unpack_word(x_in, syms, 12, x);
    unpack_word(y_in, syms, 12, y);
    unpack_word(rot_in, upd, 13, rot);
    if (!ldbm_cpr_step(&unit->cpr, &unit->cfg, x, y, rot, token_in, out_x, out_y, token_out, ex, ey))
        return 0;
    pack_word(out_x, syms, 12, x_out);
    pack_word(out_y, syms, 12, y_out);
    pack_word(ex, upd, 12, err_x);
    pack_word(ey, upd, 12, err_y);
    return 1;
}

void ldbm_dpi_cpr_commit_now(void *handle)
{
    dpi_cpr *unit = (dpi_cpr *)handle;

    ldbm_cpr_commit_now(&unit->cpr, &unit->cfg);
}

int ldbm_dpi_cpr_phase(void *handle, int pol)
{
    return (int)((dpi_cpr *)handle)->cpr.theta[pol];
}

/* frequency increment of the last output word */
int ldbm_dpi_cpr_ft_inc(void *handle)
{
    return ((dpi_cpr *)handle)->cpr.ft_inc;
}

int ldbm_dpi_cpr_ft_valid(void *handle)
{
    return ((dpi_cpr *)handle)->cpr.ft_valid;
}

/* frequency offset */

typedef struct {
    ldbm_foe foe;
    ldbm_foe_cfg cfg;
} dpi_foe;

void *ldbm_dpi_foe_new(int lanes, int upd)
{
    dpi_foe *unit = (dpi_foe *)malloc(sizeof(dpi_foe));

    ldbm_foe_init(&unit->foe, lanes, upd);
    memset(&unit->cfg, 0, sizeof(unit->cfg));
    return unit;
}

void ldbm_dpi_foe_cfg(void *handle, int foe_en, int log2_avg, int gain_shift, int acq)
{
    dpi_foe *unit = (dpi_foe *)handle;

    unit->cfg.foe_en = foe_en;
    unit->cfg.log2_avg = log2_avg;
    unit->cfg.gain_shift = gain_shift;
    unit->cfg.acq = acq;
}

void ldbm_dpi_foe_track_cfg(void *handle, int track, int freeze)
{
    dpi_foe *unit = (dpi_foe *)handle;

    unit->cfg.track = track;
    unit->cfg.freeze = freeze;
}

void ldbm_dpi_foe_write(void *handle, int freq)
{
    ldbm_foe_write(&((dpi_foe *)handle)->foe, (uint32_t)freq);
}

void ldbm_dpi_foe_increment(void *handle, int increment, int gain)
{
    ldbm_foe_increment(&((dpi_foe *)handle)->foe, (int)ldbm_sext((uint32_t)increment, 10), gain);
}

int ldbm_dpi_foe_track_sum(void *handle)
{
    return (int)((dpi_foe *)handle)->foe.track_sum;
}

/* words that met no correction in the queue */
int ldbm_dpi_foe_late(void *handle)
{
    return (int)((dpi_foe *)handle)->foe.late_corrections;
}

int ldbm_dpi_foe_applied(void *handle)
{
    return (int)((dpi_foe *)handle)->foe.applied_corrections;
}

void ldbm_dpi_foe_step(void *handle, const svBitVecVal *x_in, const svBitVecVal *y_in, svBitVecVal *x_out,
                       svBitVecVal *y_out, svBitVecVal *rot_out)
{
    dpi_foe *unit = (dpi_foe *)handle;
    int syms = unit->foe.lanes / 2;
    ldbm_cplx x[LDBM_MAX_SYMS];
    ldbm_cplx y[LDBM_MAX_SYMS];
    ldbm_cplx out_x[LDBM_MAX_SYMS];
    ldbm_cplx out_y[LDBM_MAX_SYMS];
    ldbm_cplx rot[LDBM_MAX_UPD];

    unpack_word(x_in, syms, 12, x);
    unpack_word(y_in, syms, 12, y);
    ldbm_foe_step(&unit->foe, &unit->cfg, x, y, out_x, out_y, rot);
    pack_word(out_x, syms, 12, x_out);
    pack_word(out_y, syms, 12, y_out);
    pack_word(rot, unit->foe.upd, 13, rot_out);
}

int ldbm_dpi_foe_estimate(void *handle)
{
    return (int)(((dpi_foe *)handle)->foe.estimate & 0xffffff);
}

int ldbm_dpi_foe_freq(void *handle)
{
    return (int)((dpi_foe *)handle)->foe.freq;
}

/* 2x2 mimo equalizer */

typedef struct {
    ldbm_mimo mimo;
    ldbm_mimo_cfg cfg;
} dpi_mimo;

void *ldbm_dpi_mimo_new(int lanes)
{
    dpi_mimo *unit = (dpi_mimo *)malloc(sizeof(dpi_mimo));

    ldbm_mimo_init(&unit->mimo, lanes);
    unit->cfg.taps = 15;
    unit->cfg.mode = 0;
    unit->cfg.mu_shift = 10;
    unit->cfg.init_spike = 1;
    unit->cfg.cma_r2 = 524288;
    unit->cfg.format = 0;
    unit->cfg.sing_thresh = 4096;
    unit->cfg.centre_thresh = 16;
    unit->cfg.centre_en = 1;
    return unit;
}

int ldbm_dpi_mimo_upd(void *handle)
{
    return ((dpi_mimo *)handle)->mimo.upd;
}

void ldbm_dpi_mimo_cfg(void *handle, int taps, int mode, int mu_shift, int init_spike, int cma_r2)
{
    dpi_mimo *unit = (dpi_mimo *)handle;

    unit->cfg.taps = taps;
    unit->cfg.mode = mode;
    unit->cfg.mu_shift = mu_shift;
    unit->cfg.init_spike = init_spike;
    unit->cfg.cma_r2 = (uint32_t)cma_r2;
}

void ldbm_dpi_mimo_checks(void *handle, int format, int sing_thresh, int centre_thresh, int centre_en)
{
    dpi_mimo *unit = (dpi_mimo *)handle;

    unit->cfg.format = format;
    unit->cfg.sing_thresh = sing_thresh;
    unit->cfg.centre_thresh = centre_thresh;
    unit->cfg.centre_en = centre_en;
}

/* mode and R2 in the clock after output word n left */
void ldbm_dpi_mimo_row_cfg(void *handle, int word, int mode, int cma_r2)
{
    ldbm_mimo_row_cfg(&((dpi_mimo *)handle)->mimo, word, mode, (uint32_t)cma_r2);
}

/* FORMAT at the end of the clock in which output word n leaves */
void ldbm_dpi_mimo_leave(void *handle, int word, int format)
{
    ldbm_mimo_leave(&((dpi_mimo *)handle)->mimo, word, format);
}

/* restart, drop and repeat bits of the last input word, the three counts of actions, the pulses of the
   current clock, then CNT_CMA_RESTART, CNT_MIMO_DROP and CNT_MIMO_REPEAT as the register block holds them */
int ldbm_dpi_mimo_events(void *handle, int which)
{
    ldbm_mimo *mimo = &((dpi_mimo *)handle)->mimo;

    switch (which) {
    case 1:
        return (int)mimo->restarts;
    case 2:
        return (int)mimo->drops;
    case 3:
        return (int)mimo->repeats;
    case 4:
        return mimo->pulses;
    case 5:
    case 6:
    case 7:
        return (int)mimo->counter[which - 5];
    default:
        return mimo->events;
    }
}

void ldbm_dpi_mimo_clock(void *handle)
{
    ldbm_mimo_clock(&((dpi_mimo *)handle)->mimo);
}

void ldbm_dpi_mimo_host_write(void *handle, int filter, int tap, int value)
{
    ldbm_mimo_host_write(&((dpi_mimo *)handle)->mimo, filter, tap, (uint32_t)value);
}

void ldbm_dpi_mimo_request_init(void *handle)
{
    ldbm_mimo_request_init(&((dpi_mimo *)handle)->mimo);
}

void ldbm_dpi_mimo_commit_now(void *handle)
{
    dpi_mimo *unit = (dpi_mimo *)handle;

    ldbm_mimo_commit_now(&unit->mimo, &unit->cfg);
}

void ldbm_dpi_mimo_dd_error(void *handle, const svBitVecVal *err_x, const svBitVecVal *err_y)
{
    dpi_mimo *unit = (dpi_mimo *)handle;
    ldbm_cplx ex[LDBM_MAX_UPD];
    ldbm_cplx ey[LDBM_MAX_UPD];

    unpack_word(err_x, unit->mimo.upd, 12, ex);
    unpack_word(err_y, unit->mimo.upd, 12, ey);
    ldbm_mimo_dd_error(&unit->mimo, ex, ey);
}

int ldbm_dpi_mimo_step(void *handle, const svBitVecVal *x_in, const svBitVecVal *y_in, int token_in,
                       svBitVecVal *x_out, svBitVecVal *y_out, int *token_out)
{
    dpi_mimo *unit = (dpi_mimo *)handle;
    int lanes = unit->mimo.lanes;
    static ldbm_word in;
    ldbm_cplx out_x[LDBM_MAX_SYMS];
    ldbm_cplx out_y[LDBM_MAX_SYMS];

    unpack_word(x_in, lanes, 10, in.x);
    unpack_word(y_in, lanes, 10, in.y);
    in.valid = 1;
    in.token = token_in;
    if (!ldbm_mimo_step(&unit->mimo, &unit->cfg, &in, out_x, out_y, token_out))
        return 0;
    pack_word(out_x, lanes / 2, 12, x_out);
    pack_word(out_y, lanes / 2, 12, y_out);
    return 1;
}

/* stored tap as MIMO_TAP_DATA reads it */
int ldbm_dpi_mimo_tap(void *handle, int filter, int tap)
{
    dpi_mimo *unit = (dpi_mimo *)handle;
    uint32_t re;
    uint32_t im;

    if (tap >= LDBM_MIMO_TAPS)
        return 0;
    re = (uint32_t)ldbm_asr(unit->mimo.acc_re[filter][tap], 8) & 0xffff;
    im = (uint32_t)ldbm_asr(unit->mimo.acc_im[filter][tap], 8) & 0xffff;
    return (int)(re | (im << 16));
}

/* soft demapper and packer */

typedef struct {
    ldbm_demap demap;
    ldbm_pack pack;
    ldbm_skid skid;
    int complete;
    int8_t beat[LDBM_MAX_LLRS];
    int user;
} dpi_output;

void *ldbm_dpi_out_new(int lanes)
{
    dpi_output *unit = (dpi_output *)malloc(sizeof(dpi_output));

    ldbm_demap_init(&unit->demap, lanes);
    ldbm_pack_init(&unit->pack, lanes);
    ldbm_skid_init(&unit->skid);
    unit->complete = 0;
    return unit;
}

static void pack_llrs(const int8_t *llr, int count, svBitVecVal *bus)
{
    int i;

    for (i = 0; i < count; i++)
        ldbm_put_bits((uint32_t *)bus, 5 * i, 5, (uint64_t)(int64_t)llr[i]);
}

static void unpack_llrs(const svBitVecVal *bus, int count, int8_t *llr)
{
    int i;

    for (i = 0; i < count; i++)
        llr[i] = (int8_t)ldbm_sext(ldbm_get_bits((const uint32_t *)bus, 5 * i, 5), 5);
}

void ldbm_dpi_demap(void *handle, int format, int scale, const svBitVecVal *x_in, const svBitVecVal *y_in,
                    int token, svBitVecVal *llr_out, int *format_out)
{
    dpi_output *unit = (dpi_output *)handle;
    int lanes = unit->demap.lanes;
    ldbm_demap_cfg cfg;
    ldbm_cplx x[LDBM_MAX_SYMS];
    ldbm_cplx y[LDBM_MAX_SYMS];
    int8_t llr[LDBM_MAX_LLRS];

    cfg.format = format;
    cfg.scale = scale;
    unpack_word(x_in, lanes / 2, 12, x);
    unpack_word(y_in, lanes / 2, 12, y);
    ldbm_demap_step(&unit->demap, &cfg, x, y, token, llr, format_out);
    pack_llrs(llr, 6 * lanes, llr_out);
}

void ldbm_dpi_demap_commit_now(void *handle, int format, int scale)
{
    ldbm_demap_cfg cfg;

    cfg.format = format;
    cfg.scale = scale;
    ldbm_demap_commit_now(&((dpi_output *)handle)->demap, &cfg);
}

int ldbm_dpi_pack_enable(void *handle, int enable)
{
    return ldbm_pack_enable(&((dpi_output *)handle)->pack, enable);
}

int ldbm_dpi_pack(void *handle, const svBitVecVal *llr_in, int format, svBitVecVal *beat_out, int *user)
{
    dpi_output *unit = (dpi_output *)handle;
    int lanes = unit->pack.lanes;
    int8_t llr[LDBM_MAX_LLRS];
    int8_t beat[LDBM_MAX_LLRS];

    unpack_llrs(llr_in, 6 * lanes, llr);
    if (!ldbm_pack_step(&unit->pack, llr, format, beat, user))
        return 0;
    pack_llrs(beat, 6 * lanes, beat_out);
    memcpy(unit->beat, beat, sizeof(beat));
    unit->user = *user;
    unit->complete = 1;
    return 1;
}

/* TVALID, TDATA, TUSER and inc_overflow of the output fifo in the current clock */
int ldbm_dpi_out_fifo(void *handle, svBitVecVal *data, int *user, int *overflow)
{
    dpi_output *unit = (dpi_output *)handle;
    ldbm_skid *skid = &unit->skid;

    *overflow = skid->overflow;
    *user = 0;
    if (!skid->count)
        return 0;
    pack_llrs(skid->beat[0], 6 * unit->pack.lanes, data);
    *user = skid->user[0];
    return 1;
}

/* end of the clock with TREADY and the beat the packer completed in it, if any; 1 when a beat is dropped */
int ldbm_dpi_out_clock(void *handle, int ready)
{
    dpi_output *unit = (dpi_output *)handle;
    int drop = ldbm_skid_clock(&unit->skid, ready, unit->beat, unit->user, unit->complete);

    unit->complete = 0;
    return drop;
}

/* beats sent, then beats dropped of format 0, 1 and 2 */
int ldbm_dpi_out_count(void *handle, int which)
{
    ldbm_skid *skid = &((dpi_output *)handle)->skid;

    return (int)(which == 0 ? skid->sent : skid->dropped[(which - 1) & 3]);
}

/* timing detector and loop */

void *ldbm_dpi_tr_new(int lanes)
{
    ldbm_timing *tm = (ldbm_timing *)malloc(sizeof(ldbm_timing));

    ldbm_timing_init(tm, lanes);
    return tm;
}

int ldbm_dpi_tr_link(int bulk, const svBitVecVal *sec_disp, const svBitVecVal *bypass)
{
    int disp[LDBM_SECTIONS];
    int off[LDBM_SECTIONS];
    int s;

    for (s = 0; s < LDBM_SECTIONS; s++) {
        disp[s] = (int)ldbm_sext(ldbm_get_bits((const uint32_t *)sec_disp, 16 * s, 16), 16);
        off[s] = (int)ldbm_get_bits((const uint32_t *)bypass, s, 1);
    }
    return ldbm_timing_link_disp((int)ldbm_sext((uint64_t)bulk, 16), disp, off);
}

void ldbm_dpi_tr_load(void *handle, int link_disp)
{
    ldbm_timing_load((ldbm_timing *)handle, link_disp);
}

/* band words of the two clocks of a block: slot s holds X(k1) low and X(k2) high */
int ldbm_dpi_tr_block(void *handle, const svBitVecVal *x0, const svBitVecVal *y0, const svBitVecVal *x1,
                      const svBitVecVal *y1)
{
    ldbm_timing *tm = (ldbm_timing *)handle;
    int lanes = tm->lanes;
    int n = 4 * lanes;
    static ldbm_cplx bins[2][LDBM_MAX_N];
    const svBitVecVal *band[2][2];
    int pol;
    int half;
    int slot;

    band[0][0] = x0;
    band[1][0] = y0;
    band[0][1] = x1;
    band[1][1] = y1;
    memset(bins, 0, sizeof(bins));
    for (pol = 0; pol < 2; pol++)
        for (half = 0; half < 2; half++) {
            ldbm_cplx pair[2 * LDBM_MAX_BAND];

            unpack_word(band[pol][half], lanes / 4, 16, pair);
            for (slot = 0; slot < lanes / 8; slot++) {
                int delta = -lanes / 8 + 2 * slot + half;
                bins[pol][(n - lanes + delta) % n] = pair[2 * slot];
                bins[pol][lanes + delta] = pair[2 * slot + 1];
            }
        }
    return ldbm_timing_detect(tm, bins[0], bins[1]);
}

void ldbm_dpi_tr_update(void *handle, int error, int kp_shift, int ki_shift)
{
    ldbm_timing_update((ldbm_timing *)handle, error, kp_shift, ki_shift);
}

void ldbm_dpi_tr_write(void *handle, int phase)
{
    ldbm_timing_write((ldbm_timing *)handle, phase);
}

int ldbm_dpi_tr_phase(void *handle)
{
    return (int)(((ldbm_timing *)handle)->phase >> 16);
}

/* blind cd scan, fed with the band words of each clock of a block */

typedef struct {
    ldbm_scan scan;
    ldbm_cplx tone[LDBM_MAX_BAND];
} dpi_scan;

void *ldbm_dpi_scan_new(int lanes)
{
    dpi_scan *handle = (dpi_scan *)calloc(1, sizeof(dpi_scan));

    ldbm_scan_init(&handle->scan, lanes);
    return handle;
}

void ldbm_dpi_scan_start(void *handle, int log2_blocks, int coarse, int fine)
{
    ldbm_scan_start(&((dpi_scan *)handle)->scan, log2_blocks, coarse, fine);
}

void ldbm_dpi_scan_abort(void *handle)
{
    ldbm_scan_abort(&((dpi_scan *)handle)->scan);
}

int ldbm_dpi_scan_busy(void *handle)
{
    return ldbm_scan_busy(&((dpi_scan *)handle)->scan);
}

/* one clock of band words; 1 when the clock-1 bins ended the last fine block */
int ldbm_dpi_scan_half(void *handle, int half, const svBitVecVal *band_x, const svBitVecVal *band_y)
{
    dpi_scan *scan = (dpi_scan *)handle;
    int lanes = scan->scan.lanes;
    ldbm_cplx pair_x[2 * LDBM_MAX_BAND];
    ldbm_cplx pair_y[2 * LDBM_MAX_BAND];
    int slot;

    unpack_word(band_x, lanes / 4, 16, pair_x);
    unpack_word(band_y, lanes / 4, 16, pair_y);
    for (slot = 0; slot < lanes / 8; slot++)
        ldbm_scan_tone_pair(lanes, pair_x[2 * slot], pair_x[2 * slot + 1], pair_y[2 * slot], pair_y[2 * slot + 1],
                            &scan->tone[2 * slot + (half ? 1 : 0)]);
    if (!half)
        return 0;
    return ldbm_scan_block(&scan->scan, scan->tone);
}

int ldbm_dpi_scan_estimate(void *handle)
{
    return ((dpi_scan *)handle)->scan.estimate;
}

int ldbm_dpi_scan_cost(void *handle)
{
    return (int)((dpi_scan *)handle)->scan.cost;
}

/* fine winner before the refinement */
int ldbm_dpi_scan_winner(void *handle)
{
    return ((dpi_scan *)handle)->scan.best_disp;
}

/* acquisition sequencer, one call per clock */

typedef struct {
    ldbm_seq seq;
    ldbm_seq_cfg cfg;
} dpi_seq;

void *ldbm_dpi_seq_new(int lanes)
{
    dpi_seq *handle = (dpi_seq *)calloc(1, sizeof(dpi_seq));

    ldbm_seq_init(&handle->seq, lanes);
    ldbm_seq_cfg_reset(&handle->cfg);
    return handle;
}

void ldbm_dpi_seq_reset(void *handle)
{
    dpi_seq *seq = (dpi_seq *)handle;

    ldbm_seq_init(&seq->seq, seq->seq.lanes);
}

void ldbm_dpi_seq_cfg(void *handle, const svBitVecVal *timeouts, int slip_max, int tr_err_max, int clip_freeze,
                      int los_thresh, int foe_log2_avg)
{
    dpi_seq *seq = (dpi_seq *)handle;
    int k;

    for (k = 0; k < LDBM_SEQ_TIMEOUTS; k++)
        seq->cfg.timeout[k] = (int)ldbm_get_bits((const uint32_t *)timeouts, 16 * k, 16);
    seq->cfg.slip_max = slip_max & 0xffff;
    seq->cfg.tr_err_max = tr_err_max & 0xffff;
    seq->cfg.clip_freeze = clip_freeze & 0xff;
    seq->cfg.los_thresh = los_thresh & 0xffff;
    seq->cfg.foe_log2_avg = foe_log2_avg & 15;
}

static void seq_inputs(int flags, const svBitVecVal *power, const svBitVecVal *clip, int clip_width, int tr_err,
                       int slip_x, int slip_y, int format_active, int scan_est, ldbm_seq_in *in)
{
    int k;

    memset(in, 0, sizeof(*in));
    in->auto_mode = flags & 1;
    in->adc_valid = (flags >> 1) & 1;
    in->los = (flags >> 2) & 1;
    in->stall = (flags >> 3) & 1;
    in->bin_valid = (flags >> 4) & 1;
    in->bin_half = (flags >> 5) & 1;
    in->cma_restart = (flags >> 6) & 1;
    in->snr_low = (flags >> 7) & 1;
    in->format_done = (flags >> 8) & 1;
    in->scan_done = (flags >> 9) & 1;
    in->bank_done = (flags >> 10) & 1;
    in->host_scan_start = (flags >> 11) & 1;
    for (k = 0; k < LDBM_ADC_LANES; k++) {
        in->power[k] = (int)ldbm_get_bits((const uint32_t *)power, 20 * k, 20);
        in->clip[k] = (int)ldbm_get_bits((const uint32_t *)clip, clip_width * k, clip_width);
    }
    in->tr_err = (int)ldbm_sext((uint64_t)(uint32_t)tr_err, 16);
    in->slip_x = slip_x;
    in->slip_y = slip_y;
    in->format_active = format_active;
    in->scan_est = (int)ldbm_sext((uint64_t)(uint32_t)scan_est, 16);
}

static int pack_seq_out(const ldbm_seq_out *out)
{
    return (out->state & 15) | (out->locked << 4) | (out->llr_en << 5) | (out->tr_en << 6) | (out->foe_en << 7) |
           (out->cpr_en << 8) | ((out->mimo_mode & 3) << 9) | (out->mimo_init << 11) | (out->scan_start << 12) |
           (out->scan_abort << 13) | (out->bank_req << 14) | (out->inc_reacq << 15) | (out->ev_lock_lost << 16) |
           (out->ev_locked << 17) | (out->scan_host_done << 18) | (out->foe_track << 19);
}

/*
 * one clock: returns the outputs expected in this clock, packed as below, then takes the
 * clock's decisions. Input flags: bit 0 auto, 1 adc_valid, 2 los, 3 stall, 4 bin_valid,
 * 5 bin_half, 6 cma_restart, 7 snr_low, 8 format_done, 9 scan_done, 10 bank_done,
 * 11 host_scan_start. Outputs: bits 3:0 state, 4 locked, 5 llr_en, 6 tr_en, 7 foe_en,
 * 8 cpr_en, 10:9 mimo_mode, 11 mimo_init, 12 scan_start, 13 scan_abort, 14 bank_req,
 * 15 inc_reacq, 16 ev_lock_lost, 17 ev_locked, 18 scan_host_done, 19 foe_track.
 */
int ldbm_dpi_seq_clock(void *handle, int flags, const svBitVecVal *power, const svBitVecVal *clip, int clip_width,
                       int tr_err, int slip_x, int slip_y, int format_active, int scan_est, int *expected_est)
{
    dpi_seq *seq = (dpi_seq *)handle;
    ldbm_seq_in in;
    ldbm_seq_out now;

    seq_inputs(flags, power, clip, clip_width, tr_err, slip_x, slip_y, format_active, scan_est, &in);
    ldbm_seq_follow(&seq->seq, &now);
    *expected_est = now.scan_est & 0xffff;
    ldbm_seq_clock(&seq->seq, &seq->cfg, &in);
    return pack_seq_out(&now);
}

void ldbm_dpi_free(void *handle)
{
    free(handle);
}

#ifdef __cplusplus
}
#endif
