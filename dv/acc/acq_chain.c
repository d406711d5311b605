/* the top-level model in manual mode with the testbench's ADC model, for probes of an acquisition record */
#include "../top/top_model.c"

void acq_taps(void *handle, int *out)
{
    const ldbm_mimo *mimo = &((top_model *)handle)->chain.mimo;
    int f;
    int j;

    for (f = 0; f < 4; f++)
        for (j = 0; j < LDBM_MIMO_TAPS; j++) {
            out[2 * (LDBM_MIMO_TAPS * f + j)] = mimo->acc_re[f][j] >> 8;
            out[2 * (LDBM_MIMO_TAPS * f + j) + 1] = mimo->acc_im[f][j] >> 8;
        }
}

long acq_restarts(void *handle)
{
    return ((top_model *)handle)->chain.mimo.restarts;
}

/* words of ADC input with the loop's timing phase; the equalizer output goes to out, words x (X, Y) x S x (I, Q) */
long acq_run(void *handle, long words, int *phase, short *out, long out_words)
{
    top_model *model = (top_model *)handle;
    ldbm_chain *chain = &model->chain;
    static svBitVecVal bus[4][ADC_MAX_LANES * 8 / 32];
    int syms = model->lanes / 2;
    long produced = 0;
    long w;
    int i;

    for (w = 0; w < words; w++) {
        int next;

        while ((next = top_model_tr_next(model)) >= 0)
            *phase = next;
        adc_next(*phase, bus[0], bus[1], bus[2], bus[3]);
        top_model_step(model, bus[0], bus[1], bus[2], bus[3]);
        for (i = 0; i < chain->mimo_out.count; i++) {
            short *slot = out + (size_t)produced * 4 * syms;
            int s;

            if (produced == out_words)
                return -1;
            for (s = 0; s < syms; s++) {
                slot[2 * s] = (short)chain->mimo_out.word[i].x[s].re;
                slot[2 * s + 1] = (short)chain->mimo_out.word[i].x[s].im;
                slot[2 * syms + 2 * s] = (short)chain->mimo_out.word[i].y[s].re;
                slot[2 * syms + 2 * s + 1] = (short)chain->mimo_out.word[i].y[s].im;
            }
            produced++;
        }
    }
    return produced;
}

