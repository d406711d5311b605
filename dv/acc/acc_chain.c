#include <stdlib.h>
#include <string.h>

#include "../model/ldbm.h"

typedef struct {
    ldbm_chain chain;
    int mimo_point;
    int32_t raw[LDBM_ADC_LANES][LDBM_MAX_LANES];
} acc_handle;

void *acc_new(int lanes)
{
    acc_handle *handle;

    if (lanes < 16 || lanes > LDBM_MAX_LANES || (lanes & (lanes - 1)))
        return NULL;
    handle = (acc_handle *)calloc(1, sizeof(acc_handle));
    if (handle)
        ldbm_chain_init(&handle->chain, lanes);
    return handle;
}

void acc_free(void *handle)
{
    free(handle);
}

/* fields the measurement programs, by register and field name */
static int *field(ldbm_chain *chain, const char *name)
{
    const struct {
        const char *name;
        int *slot;
    } fields[] = {
        {"CD_DISP", &chain->shadow.cd_disp},
        {"CD_TRIM", &chain->shadow.cd.trim},
        {"CD_EDGE", &chain->shadow.cd.edge},
        {"MIMO_TAPS", &chain->shadow.mimo_taps},
        {"CPR_WIN", &chain->shadow.cpr_m1},
        {"FORMAT", &chain->shadow.format},
        {"LLR_SCALE", &chain->shadow.llr_scale},
        {"CTRL.LLR_EN", &chain->direct.llr_en},
        {"CTRL.FOE_EN", &chain->direct.foe.foe_en},
        {"CTRL.CPR_EN", &chain->direct.cpr_en},
        {"CTRL.MIMO_MODE", &chain->direct.mimo.mode},
        {"MIMO_CTRL.MU_SHIFT", &chain->direct.mimo.mu_shift},
        {"MIMO_CTRL.INIT_SPIKE", &chain->direct.mimo.init_spike},
        {"MIMO_SING.THRESH", &chain->direct.mimo.sing_thresh},
        {"MIMO_CENTRE.EN", &chain->direct.mimo.centre_en},
        {"FOE_CTRL.LOG2_AVG", &chain->direct.foe.log2_avg},
        {"FOE_CTRL.GAIN_SHIFT", &chain->direct.foe.gain_shift},
        {"FOE_CTRL.ACQ", &chain->direct.foe.acq},
        {"FOE_CTRL.TRACK", &chain->direct.foe.track},
        {"FOE_CTRL.FREEZE", &chain->direct.foe.freeze},
        {"FOE_TRACK.GAIN", &chain->direct.foe.track_gain},
        {"ING_CTRL.DC_EN", &chain->direct.ing.dc_en},
        {"ING_CTRL.IQ_EN", &chain->direct.ing.iq_en},
        {"ING_CTRL.IQ_ADAPT", &chain->direct.ing.iq_adapt},
        {"ING_CTRL.DC_SHIFT", &chain->direct.ing.dc_shift},
        {"ING_CTRL.IQ_SHIFT", &chain->direct.ing.iq_shift},
        {"ING_CTRL.CLIP_FREEZE", &chain->direct.ing.clip_freeze},
    };
    size_t i;

    for (i = 0; i < sizeof(fields) / sizeof(fields[0]); i++)
        if (strcmp(fields[i].name, name) == 0)
            return fields[i].slot;
    return NULL;
}

int acc_set(void *handle, const char *name, int value)
{
    int *slot = field(&((acc_handle *)handle)->chain, name);

    if (!slot)
        return -1;
    *slot = value;
    return 0;
}

int acc_set_r2(void *handle, unsigned value)
{
    ((acc_handle *)handle)->chain.direct.mimo.cma_r2 = value & 0xfffff;
    return 0;
}

/* one section of the shadow bank, taps j = 0 to 12 in 256 = 1.0 */
int acc_section(void *handle, int section, int bypass, int taylor2, int taps, int gamma, const int *coef_re,
                const int *coef_im)
{
    ldbm_sec_cfg *sec;
    int j;

    if (section < 0 || section >= LDBM_SECTIONS)
        return -1;
    sec = &((acc_handle *)handle)->chain.shadow.dbp.sec[section];
    sec->bypass = bypass;
    sec->taylor2 = taylor2;
    sec->smooth_en = 0;
    sec->taps = taps;
    sec->gamma = (uint32_t)gamma & 0xffff;
    for (j = 0; j < LDBM_SEC_TAPS; j++) {
        sec->coef_re[j] = coef_re[j];
        sec->coef_im[j] = coef_im[j];
    }
    return 0;
}

void acc_mimo_tap(void *handle, int filter, int tap, int re, int im)
{
    ldbm_mimo_host_write(&((acc_handle *)handle)->chain.mimo, filter, tap,
                         ((uint32_t)re & 0xffff) | (((uint32_t)im & 0xffff) << 16));
}

void acc_mimo_init(void *handle)
{
    ldbm_mimo_request_init(&((acc_handle *)handle)->chain.mimo);
}

void acc_foe_write(void *handle, int freq)
{
    ldbm_foe_write(&((acc_handle *)handle)->chain.foe, (uint32_t)freq & 0xffffff);
}

void acc_commit_now(void *handle)
{
    ldbm_chain_commit_now(&((acc_handle *)handle)->chain);
}

/* codes are words x (XI, XQ, YI, YQ) x LANES, out is CPR words x (X, Y) x S x (I, Q) */
long acc_run(void *handle, const signed char *codes, long words, short *out, long out_words)
{
    acc_handle *acc = (acc_handle *)handle;
    ldbm_chain *chain = &acc->chain;
    int lanes = chain->lanes;
    int syms = lanes / 2;
    long produced = 0;
    long w;
    int k;
    int l;
    int i;

    for (w = 0; w < words; w++) {
        const signed char *word = codes + (size_t)w * LDBM_ADC_LANES * lanes;

        for (k = 0; k < LDBM_ADC_LANES; k++)
            for (l = 0; l < lanes; l++)
                acc->raw[k][l] = word[k * lanes + l];
        ldbm_chain_step(chain, acc->raw);

        for (i = 0; i < (acc->mimo_point ? chain->mimo_out.count : chain->cpr_out.count); i++) {
            const ldbm_word *delivered = acc->mimo_point ? &chain->mimo_out.word[i] : &chain->cpr_out.word[i];
            short *slot = out + (size_t)produced * 4 * syms;
            int s;

            if (produced == out_words)
                return -1;
            for (s = 0; s < syms; s++) {
                slot[2 * s] = (short)delivered->x[s].re;
                slot[2 * s + 1] = (short)delivered->x[s].im;
                slot[2 * syms + 2 * s] = (short)delivered->y[s].re;
                slot[2 * syms + 2 * s + 1] = (short)delivered->y[s].im;
            }
            produced++;
        }
    }
    return produced;
}

/* restarts, drops, repeats, then the slips counted on X and on Y */
long acc_events(void *handle, int which)
{
    ldbm_chain *chain = &((acc_handle *)handle)->chain;

    switch (which) {
    case 0:
        return chain->mimo.restarts;
    case 1:
        return chain->mimo.drops;
    case 2:
        return chain->mimo.repeats;
    case 3:
        return chain->cpr.slip_total[0];
    default:
        return chain->cpr.slip_total[1];
    }
}

/* stored taps (a >>> 8) of the four filters, re then im, 15 each */
void acc_mimo_taps(void *handle, int *out)
{
    const ldbm_mimo *mimo = &((acc_handle *)handle)->chain.mimo;
    int f;
    int j;

    for (f = 0; f < 4; f++)
        for (j = 0; j < LDBM_MIMO_TAPS; j++) {
            out[2 * (LDBM_MIMO_TAPS * f + j)] = mimo->acc_re[f][j] >> 8;
            out[2 * (LDBM_MIMO_TAPS * f + j) + 1] = mimo->acc_im[f][j] >> 8;
        }
}

/* acc_run delivers the equalizer output instead of the CPR output */
void acc_mimo_point(void *handle, int on)
{
    ((acc_handle *)handle)->mimo_point = on;
}

/* NCO frequency in 2^-24 turn per symbol */
long acc_foe_freq(void *handle)
{
    return (long)ldbm_sext(((acc_handle *)handle)->chain.foe.freq, 24);
}

static void put_word(short *slot, const ldbm_word *word, int count)
{
    int s;

    for (s = 0; s < count; s++) {
        slot[2 * s] = (short)word->x[s].re;
        slot[2 * s + 1] = (short)word->x[s].im;
        slot[2 * count + 2 * s] = (short)word->y[s].re;
        slot[2 * count + 2 * s + 1] = (short)word->y[s].im;
    }
}

static void get_word(ldbm_word *word, const short *slot, int count)
{
    int s;

    memset(word, 0, sizeof(*word));
    word->valid = 1;
    for (s = 0; s < count; s++) {
        word->x[s].re = slot[2 * s];
        word->x[s].im = slot[2 * s + 1];
        word->y[s].re = slot[2 * count + 2 * s];
        word->y[s].im = slot[2 * count + 2 * s + 1];
    }
}

/*
 * every boundary behind the bulk filter at once: equalizer input (LANES samples), equalizer, derotator
 * and phase outputs (LANES/2 symbols); counts[] returns the words of each and must hold the counts so far
 */
long acc_capture(void *handle, const signed char *codes, long words, short *eq_in, short *eq_out, short *foe_out,
                 short *cpr_out, long out_words, long *counts)
{
    acc_handle *acc = (acc_handle *)handle;
    ldbm_chain *chain = &acc->chain;
    int lanes = chain->lanes;
    int syms = lanes / 2;
    long w;
    int k;
    int l;
    int i;

    for (w = 0; w < words; w++) {
        const signed char *word = codes + (size_t)w * LDBM_ADC_LANES * lanes;

        for (k = 0; k < LDBM_ADC_LANES; k++)
            for (l = 0; l < lanes; l++)
                acc->raw[k][l] = word[k * lanes + l];
        ldbm_chain_step(chain, acc->raw);

        if (counts[0] + chain->dbp_out.count > out_words)
            return -1;
        for (i = 0; i < chain->dbp_out.count; i++)
            put_word(eq_in + (size_t)counts[0]++ * 4 * lanes, &chain->dbp_out.word[i], lanes);
        for (i = 0; i < chain->mimo_out.count; i++)
            put_word(eq_out + (size_t)counts[1]++ * 4 * syms, &chain->mimo_out.word[i], syms);
        for (i = 0; i < chain->foe_out.count; i++)
            put_word(foe_out + (size_t)counts[2]++ * 4 * syms, &chain->foe_out.word[i], syms);
        for (i = 0; i < chain->cpr_out.count; i++)
            put_word(cpr_out + (size_t)counts[3]++ * 4 * syms, &chain->cpr_out.word[i], syms);
    }
    return counts[3];
}

/*
 * the units behind one boundary on words given at it, as ldbm_chain_step runs them: stage 0 starts at the
 * equalizer input (LANES samples a word), 1 at the derotator and 2 at the phase search (LANES/2 symbols)
 */
long acc_tail(void *handle, int stage, const short *in, long words, short *out, long out_words)
{
    static ldbm_word input;
    static ldbm_word symbols;
    static ldbm_word derotated;
    static ldbm_word recovered;
    static ldbm_cplx rot[LDBM_MAX_UPD];
    static ldbm_cplx err_x[LDBM_MAX_UPD];
    static ldbm_cplx err_y[LDBM_MAX_UPD];
    ldbm_chain *chain = &((acc_handle *)handle)->chain;
    int lanes = chain->lanes;
    int syms = lanes / 2;
    ldbm_mimo_cfg mimo = chain->direct.mimo;
    ldbm_cpr_cfg cpr;
    long produced = 0;
    long w;
    int left;
    int k;

    mimo.taps = chain->shadow.mimo_taps;
    mimo.format = chain->shadow.format;
    cpr.cpr_en = chain->direct.cpr_en;
    cpr.format = chain->shadow.format;
    cpr.m1 = chain->shadow.cpr_m1;
    cpr.slip_thresh = chain->direct.cpr_slip;

    for (w = 0; w < words; w++) {
        if (stage == 0) {
            get_word(&input, in + (size_t)w * 4 * lanes, lanes);
            if (!ldbm_mimo_step(&chain->mimo, &mimo, &input, symbols.x, symbols.y, &symbols.token))
                continue;
            ldbm_mimo_leave(&chain->mimo, chain->mimo.outputs - 1, mimo.format);
        } else
            get_word(&symbols, in + (size_t)w * 4 * syms, syms);

        if (stage <= 1)
            ldbm_foe_step(&chain->foe, &chain->direct.foe, symbols.x, symbols.y, derotated.x, derotated.y, rot);
        else {
            derotated = symbols;
            for (k = 0; k < LDBM_MAX_UPD; k++) {
                rot[k].re = 2048;
                rot[k].im = 0;
            }
        }
        derotated.token = 0;

        left = ldbm_cpr_step(&chain->cpr, &cpr, derotated.x, derotated.y, rot, 0, recovered.x, recovered.y,
                             &recovered.token, err_x, err_y);
        if (chain->cpr.ft_valid)
            ldbm_foe_increment(&chain->foe, chain->cpr.ft_inc, chain->direct.foe.track_gain);
        if (!left)
            continue;
        if (produced == out_words)
            return -1;
        put_word(out + (size_t)produced++ * 4 * syms, &recovered, syms);
        ldbm_mimo_dd_error(&chain->mimo, err_x, err_y);
    }
    return produced;
}
