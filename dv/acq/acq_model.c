#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "svdpi.h"

#include "../model/ldbm.h"
#include "../top/adc_model.h"

void *top_model_new(int lanes);
void top_model_write(void *handle, int address, int data);
void top_model_commit_now(void *handle);
void *top_model_chain(void *handle);
int top_model_load_bits(const char *base, int bits_per_symbol);
void top_model_record_beat(void *handle, const svBitVecVal *data);
int top_model_llr_ber(void *handle, int base_beat, int first_word, int last_word, int guess, int span, int *errors,
                      int *bits);

/* the loop delay of the timing page at LANES = 256, and the generator and swap of a bank update */
#define TR_DELAY 36
#define BANK_CLOCKS 60
#define LATENCY_BUDGET 320
#define PENDING 4096
#define BEAT_WORDS (6 * LDBM_MAX_LANES * 5 / 32 + 1)

static const char *const state_name[] = {"IDLE",     "SIGNAL_DETECT", "CD_SCAN", "TIMING_LOCK", "CMA",
                                         "FREQ_ACQ", "RADIUS",        "DD",      "LOCKED"};

typedef struct {
    int log2_blocks;
    int coarse;
    int fine;
    int kp_shift;
    int ki_shift;
    int pmon_log2;
    int snr_ratio;
} plan_settings;

static void take_write(void *model, ldbm_seq_cfg *cfg, plan_settings *plan, int address, int data)
{
    top_model_write(model, address, data);
    if (address == 0x0100)
        cfg->clip_freeze = (data >> 16) & 255;
    else if (address == 0x0108)
        cfg->los_thresh = data & 0xffff;
    else if (address == 0x0220) {
        plan->kp_shift = data & 31;
        plan->ki_shift = (data >> 8) & 31;
    } else if (address == 0x0240)
        plan->log2_blocks = (data >> 8) & 15;
    else if (address == 0x0244) {
        plan->coarse = data & 0xffff;
        plan->fine = (data >> 16) & 0xffff;
    } else if (address == 0x0900)
        cfg->foe_log2_avg = data & 15;
    else if (address == 0x0c00)
        plan->pmon_log2 = data & 31;
    else if (address == 0x0c14)
        plan->snr_ratio = data & 0xffff;
    else if (address >= 0x0d00 && address < 0x0d1c)
        cfg->timeout[(address - 0x0d00) / 4] = data & 0xffff;
    else if (address == 0x0d1c)
        cfg->slip_max = data & 0xffff;
    else if (address == 0x0d20)
        cfg->tr_err_max = data & 0xffff;
}

int main(int argc, char **argv)
{
    static ldbm_cplx bins_x[LDBM_MAX_N];
    static ldbm_cplx bins_y[LDBM_MAX_N];
    static ldbm_cplx tone[LDBM_MAX_BAND];
    static svBitVecVal bus[4][ADC_MAX_LANES * 8 / 32];
    static int32_t raw[LDBM_ADC_LANES][LDBM_MAX_LANES];
    static int pending_phase[PENDING];
    static long pending_at[PENDING];
    plan_settings plan = {7, 150, 25, 6, 14, 12, 1024};
    const char *name;
    char path[600];
    void *model;
    ldbm_chain *chain;
    ldbm_seq seq;
    ldbm_seq_cfg cfg;
    ldbm_scan scan;
    ldbm_pmon pmon;
    ldbm_timing timing;
    ldbm_fft tone_x;
    ldbm_fft tone_y;
    FILE *regs;
    int lanes, measure, target, ber_max_ppm, link, tolerance, bits_per_symbol;
    int phase_no, address, data;
    int tr_phase = 0;
    int pending_head = 0;
    int pending_count = 0;
    long bank_at = -1;
    int snr_low = 0;
    int last_state = -1;
    long state_entry = 0;
    long first_beat = -1;
    long beats = 0;
    long record_words;
    long w;
    int errors = 0;
    int bits = 0;
    int failed = 0;

    if (argc < 3) {
        fprintf(stderr, "usage: acq_model NAME CASE_BASE\n");
        return 2;
    }
    name = argv[1];
    if (adc_open(argv[2])) {
        printf("acquisition model %s: cannot read the case %s\n", name, argv[2]);
        return 1;
    }
    lanes = adc_cfg_int("lanes", 16);
    bits_per_symbol = adc_cfg_int("bits_per_symbol", 2);
    measure = adc_cfg_int("measure_words", 1500);
    target = adc_cfg_int("target_clocks", 0);
    ber_max_ppm = adc_cfg_int("ber_max_ppm", 1000);
    link = adc_cfg_int("link", 0);
    tolerance = adc_cfg_int("est_tolerance", 50);
    record_words = adc_cfg_int("words", 0) - 400;
    if (top_model_load_bits(argv[2], bits_per_symbol)) {
        printf("acquisition model %s: cannot read the sent bits\n", name);
        return 1;
    }

    model = top_model_new(lanes);
    chain = (ldbm_chain *)top_model_chain(model);
    ldbm_seq_init(&seq, lanes);
    ldbm_seq_cfg_reset(&cfg);
    ldbm_scan_init(&scan, lanes);
    ldbm_pmon_init(&pmon, lanes);
    ldbm_timing_init(&timing, lanes);
    ldbm_fft_init(&tone_x, lanes);
    ldbm_fft_init(&tone_y, lanes);

    /* set-up writes, a commit with no word yet unless the case has none, then AUTO */
    snprintf(path, sizeof(path), "%s.regs", argv[2]);
    regs = fopen(path, "r");
    if (!regs) {
        printf("acquisition model %s: cannot read %s\n", name, path);
        return 1;
    }
    while (fscanf(regs, "%d %x %x", &phase_no, &address, &data) == 3)
        if (phase_no == 1)
            take_write(model, &cfg, &plan, address, data);
    fclose(regs);
    if (adc_cfg_int("host_commit", 1)) {
        top_model_commit_now(model);
        ldbm_timing_load(&timing, chain->cd_active_disp + chain->cd_secsum);
        ldbm_pmon_commit_now(&pmon, chain->shadow.format);
    }
    take_write(model, &cfg, &plan, 0x0008, 1);

    for (w = 0; w < record_words; w++) {
        ldbm_seq_out out = seq.out;
        ldbm_seq_in in;
        int bank_done = 0;
        int block = 0;
        int k;
        int i;

        /* sequencer registers of this clock */
        chain->direct.mimo.mode = out.mimo_mode;
        chain->direct.foe.foe_en = out.foe_en;
        chain->direct.foe.acq = out.state == LDBM_SEQ_FREQ_ACQ;
        chain->direct.foe.track = out.foe_track;
        chain->direct.foe.freeze = 0;
        chain->direct.cpr_en = out.cpr_en;
        chain->direct.llr_en = out.llr_en;
        if (out.mimo_init)
            ldbm_mimo_request_init(&chain->mimo);
        if (out.scan_start)
            ldbm_scan_start(&scan, plan.log2_blocks, plan.coarse, plan.fine);
        if (out.scan_abort)
            ldbm_scan_abort(&scan);

        /* bank update */
        if (!out.bank_req)
            bank_at = -1;
        else if (bank_at < 0)
            bank_at = w + BANK_CLOCKS;
        if (bank_at == w) {
            chain->scan_est = out.scan_est;
            ldbm_chain_bank_update(chain);
            ldbm_timing_load(&timing, chain->cd_active_disp + chain->cd_secsum);
            bank_done = 1;
            bank_at = -1;
            printf("word %ld: bank update, bulk %d ps/nm, section sum %d ps/nm\n", w, chain->cd_active_disp,
                   chain->cd_secsum);
        }

        /* adc at the phase of the loop */
        while (pending_count && pending_at[pending_head] <= w) {
            tr_phase = pending_phase[pending_head];
            pending_head = (pending_head + 1) % PENDING;
            pending_count--;
        }
        for (k = 0; k < 4; k++)
            memset(bus[k], 0, sizeof(bus[k]));
        adc_next(tr_phase, bus[0], bus[1], bus[2], bus[3]);
        for (k = 0; k < LDBM_ADC_LANES; k++)
            for (i = 0; i < lanes; i++)
                raw[k][i] = (int32_t)ldbm_sext(ldbm_get_bits((const uint32_t *)bus[k], 8 * i, 8), 8);

        ldbm_chain_step(chain, raw);

        /* timing and scan on the bins of each block */
        memset(&in, 0, sizeof(in));
        if (chain->ing_out.count) {
            const ldbm_word *word = &chain->ing_out.word[0];
            int token_x;
            int token_y;

            ldbm_fft_step(&tone_y, word->y, word->token, bins_y, &token_y);
            if (ldbm_fft_step(&tone_x, word->x, word->token, bins_x, &token_x)) {
                int32_t error = ldbm_timing_detect(&timing, bins_x, bins_y);

                block = 1;
                in.tr_err = error;
                if (out.tr_en && pending_count < PENDING) {
                    ldbm_timing_update(&timing, error, plan.kp_shift, plan.ki_shift);
                    pending_phase[(pending_head + pending_count) % PENDING] = (int)(timing.phase >> 16);
                    pending_at[(pending_head + pending_count) % PENDING] = w + TR_DELAY;
                    pending_count++;
                }
                if (ldbm_scan_busy(&scan)) {
                    ldbm_scan_tone(lanes, bins_x, bins_y, tone);
                    if (ldbm_scan_block(&scan, tone)) {
                        in.scan_done = 1;
                        printf("word %ld: scan estimate %d ps/nm, coarse winner %d ps/nm, cost %u\n", w,
                               scan.estimate, scan.coarse_winner, scan.cost);
                    }
                }
            }
        }

        /* monitor, slips and beats */
        for (i = 0; i < chain->cpr_out.count; i++) {
            if (ldbm_pmon_word(&pmon, plan.pmon_log2, chain->cpr_out.word[i].x, chain->cpr_out.word[i].y,
                               chain->cpr_out.word[i].token, chain->shadow.format))
                snr_low = ldbm_pmon_snr_low(pmon.sig, pmon.err, plan.snr_ratio);
            in.slip_x += chain->cpr.slips[0];
            in.slip_y += chain->cpr.slips[1];
        }
        for (i = 0; i < chain->beats; i++) {
            static svBitVecVal beat[BEAT_WORDS];
            int j;

            memset(beat, 0, sizeof(beat));
            for (j = 0; j < 6 * lanes; j++)
                ldbm_put_bits(beat, 5 * j, 5, (uint64_t)(int64_t)chain->beat[i][j]);
            top_model_record_beat(model, beat);
            if (first_beat < 0)
                first_beat = w;
            beats++;
        }

        /* sequencer */
        in.auto_mode = 1;
        in.adc_valid = 1;
        in.los = chain->ing_status.los;
        for (k = 0; k < LDBM_ADC_LANES; k++) {
            in.power[k] = chain->ing_status.power[k];
            in.clip[k] = chain->ing_status.clip[k];
        }
        in.bin_valid = block;
        in.bin_half = block;
        in.cma_restart = chain->mimo_out.count && (chain->mimo.events & LDBM_MIMO_RESTART);
        in.snr_low = snr_low;
        in.format_active = chain->shadow.format;
        in.scan_est = scan.estimate;
        in.bank_done = bank_done;
        ldbm_seq_clock(&seq, &cfg, &in);

        if (seq.state != last_state) {
            printf("word %ld: %s after %ld words%s, frequency %d, estimate %d, slips %ld %ld, monitor SNR %.2f dB\n",
                   w + 1, state_name[seq.state], w + 1 - state_entry, seq.out.inc_reacq ? ", time-out" : "",
                   (int)ldbm_sext(chain->foe.freq, 24), chain->foe.estimate, chain->cpr.slip_total[0],
                   chain->cpr.slip_total[1],
                   pmon.err[0] + pmon.err[1] ? 10.0 * log10((double)(pmon.sig[0] + pmon.sig[1]) /
                                                              (double)(pmon.err[0] + pmon.err[1]))
                                             : 0.0);
            last_state = seq.state;
            state_entry = w + 1;
        }
        if (first_beat >= 0 && w >= first_beat + measure)
            break;
    }

    if (first_beat < 0) {
        printf("acquisition model %s: no lock within %ld words\n", name, w);
        return 1;
    }
    {
        int per_word = lanes * bits_per_symbol;
        int llr_words = (int)(beats * 6 * lanes / per_word);
        int guess = (int)(first_beat - 16) * lanes / 2;
        int found = chain->cd_active_disp + chain->cd_secsum;
        double ppm;

        if (llr_words <= 8 ||
            top_model_llr_ber(model, 0, 8, llr_words, guess, 16 * lanes, &errors, &bits) != 0 || bits < 1000) {
            printf("acquisition model %s: bit count failed\n", name);
            return 1;
        }
        ppm = 1e6 * errors / bits;
        printf("acquisition model %s: first LLR beat at word %ld, at most %ld clocks with the latency budget "
               "(target %d); %d bit errors in %d (%.0f ppm, limit %d); bulk %d plus sections %d ps/nm for a "
               "link of %d\n",
               name, first_beat, first_beat + LATENCY_BUDGET, target, errors, bits, ppm, ber_max_ppm,
               chain->cd_active_disp, chain->cd_secsum, link);
        failed |= target > 0 && first_beat + LATENCY_BUDGET > target;
        failed |= ppm > ber_max_ppm;
        failed |= found > link + tolerance || found < link - tolerance;
    }
    return failed;
}
