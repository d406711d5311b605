#include <string.h>

#include "ldbm.h"

#define SIGNAL_WORDS 128
#define TIMING_BLOCKS 64
#define CMA_WORDS 4096
#define RADIUS_WORDS 2048
#define DD_WORDS 2048
#define RUN_LIMIT 16
#define SLIP_WINDOW 65536
#define SLIP_LIMIT 65536
#define WORDS_MAX 65535L
#define DWELL_MAX ((1L << 20) - 1)

static int log2_of(int n)
{
    int bits = 0;

    while ((1 << bits) < n)
        bits++;
    return bits;
}

void ldbm_seq_cfg_reset(ldbm_seq_cfg *cfg)
{
    static const int timeouts[LDBM_SEQ_TIMEOUTS] = {512, 9000, 6000, 10000, 2000, 5000, 5000};

    memset(cfg, 0, sizeof(*cfg));
    memcpy(cfg->timeout, timeouts, sizeof(timeouts));
    cfg->slip_max = 16;
    cfg->tr_err_max = 0x2000;
    cfg->clip_freeze = 4;
    cfg->los_thresh = 0x100;
    cfg->foe_log2_avg = 4;
}

void ldbm_seq_init(ldbm_seq *seq, int lanes)
{
    memset(seq, 0, sizeof(*seq));
    seq->lanes = lanes;
    seq->state = LDBM_SEQ_IDLE;
}

static void fields_of(int state, ldbm_seq_out *out)
{
    out->tr_en = state >= LDBM_SEQ_TIMING_LOCK;
    out->foe_en = state >= LDBM_SEQ_FREQ_ACQ;
    out->cpr_en = state >= LDBM_SEQ_RADIUS;
    out->foe_track = state >= LDBM_SEQ_RADIUS;
    out->llr_en = state == LDBM_SEQ_LOCKED;
    out->locked = state == LDBM_SEQ_LOCKED;
    switch (state) {
    case LDBM_SEQ_CMA:
    case LDBM_SEQ_FREQ_ACQ:
        out->mimo_mode = 1;
        break;
    case LDBM_SEQ_RADIUS:
        out->mimo_mode = 2;
        break;
    case LDBM_SEQ_DD:
    case LDBM_SEQ_LOCKED:
        out->mimo_mode = 3;
        break;
    default:
        out->mimo_mode = 0;
        break;
    }
}

static int timeout_of(const ldbm_seq_cfg *cfg, int state)
{
    if (state < LDBM_SEQ_SIGNAL_DETECT || state > LDBM_SEQ_DD)
        return 0;
    return cfg->timeout[state - LDBM_SEQ_SIGNAL_DETECT];
}

static void enter(ldbm_seq *seq, int state)
{
    seq->state = state;
    seq->words = 0;
    seq->dwell = 0;
    seq->signal_count = 0;
    seq->timing_count = 0;
    seq->timing_sum = 0;
    seq->scan_finished = 0;
    seq->bank_wait = 0;
    seq->slip_window = 0;
    seq->slips = 0;
    /* the loss-of-lock runs count only what LOCKED takes */
    if (state == LDBM_SEQ_LOCKED) {
        seq->clip_run = 0;
        seq->tr_err_run = 0;
    }
}

/* decisions of one clock from the count registers and the sampled inputs; seq->out then holds the
   outputs of the next clock */
void ldbm_seq_decide(ldbm_seq *seq, const ldbm_seq_cfg *cfg, const ldbm_seq_in *in)
{
    int state = seq->state;
    int valid = in->adc_valid != 0;
    int clip_delay = log2_of(seq->lanes) + 1;
    int clip_valid = seq->valid_line[clip_delay - 1];
    int block_sample = in->bin_valid && in->bin_half;
    int magnitude = in->tr_err < 0 ? -in->tr_err : in->tr_err;
    int acquiring = state >= LDBM_SEQ_CD_SCAN && state <= LDBM_SEQ_DD;
    int timeout = timeout_of(cfg, state);
    int next = state;
    int reenter = 0;
    int reacq = 0;
    int lock_lost = 0;
    int first_scan_clock = state == LDBM_SEQ_CD_SCAN && seq->out.scan_start;
    int scan_over;
    int abort;
    int host_start;
    int k;

    /* decision in priority order */
    if (!in->auto_mode) {
        next = LDBM_SEQ_IDLE;
    } else if (state == LDBM_SEQ_LOCKED &&
               (in->los || in->stall || seq->clip_run >= RUN_LIMIT || seq->slips > cfg->slip_max ||
                seq->tr_err_run >= RUN_LIMIT || in->snr_low)) {
        next = LDBM_SEQ_SIGNAL_DETECT;
        reacq = 1;
        lock_lost = 1;
        reenter = 1;
    } else if (acquiring && (in->los || in->stall)) {
        next = LDBM_SEQ_SIGNAL_DETECT;
    } else if (in->format_done && state >= LDBM_SEQ_CMA) {
        next = LDBM_SEQ_CMA;
        reenter = 1;
    } else if (timeout && seq->words >= timeout) {
        next = LDBM_SEQ_SIGNAL_DETECT;
        reacq = 1;
        reenter = 1;
    } else {
        switch (state) {
        case LDBM_SEQ_IDLE:
            next = LDBM_SEQ_SIGNAL_DETECT;
            break;
        case LDBM_SEQ_SIGNAL_DETECT:
            if (seq->signal_count >= SIGNAL_WORDS)
                next = LDBM_SEQ_CD_SCAN;
            break;
        case LDBM_SEQ_CD_SCAN:
            if (seq->bank_wait && in->bank_done)
                next = LDBM_SEQ_TIMING_LOCK;
            break;
        case LDBM_SEQ_TIMING_LOCK:
            if (seq->timing_count == TIMING_BLOCKS && seq->timing_sum <= 32L * cfg->tr_err_max)
                next = LDBM_SEQ_CMA;
            break;
        case LDBM_SEQ_CMA:
            if (seq->dwell >= CMA_WORDS)
                next = LDBM_SEQ_FREQ_ACQ;
            break;
        case LDBM_SEQ_FREQ_ACQ:
            if (seq->dwell >= (1L << (cfg->foe_log2_avg + 4)))
                next = in->format_active ? LDBM_SEQ_RADIUS : LDBM_SEQ_DD;
            break;
        case LDBM_SEQ_RADIUS:
            if (seq->dwell >= RADIUS_WORDS)
                next = LDBM_SEQ_DD;
            break;
        case LDBM_SEQ_DD:
            if (seq->dwell >= DD_WORDS)
                next = LDBM_SEQ_LOCKED;
            break;
        default:
            break;
        }
    }
    /* a scan_done in the clock of leaving counts as finished, except in the clock of scan_start */
    scan_over = seq->scan_finished || (in->scan_done && !first_scan_clock);
    abort = state == LDBM_SEQ_CD_SCAN && next != LDBM_SEQ_CD_SCAN && !scan_over;

    /* count registers take this clock */
    if (clip_valid) {
        int total = 0;

        for (k = 0; k < LDBM_ADC_LANES; k++)
            total += in->clip[k];
        seq->clip_run = total > cfg->clip_freeze ? seq->clip_run + 1 : 0;
    }
    for (k = LDBM_SEQ_CLIP_DELAY - 1; k > 0; k--)
        seq->valid_line[k] = seq->valid_line[k - 1];
    seq->valid_line[0] = valid;
    if (block_sample) {
        if (seq->timing_count == TIMING_BLOCKS) {
            seq->timing_count = 1;
            seq->timing_sum = magnitude;
        } else {
            seq->timing_count++;
            seq->timing_sum += magnitude;
        }
        seq->tr_err_run = magnitude > cfg->tr_err_max ? seq->tr_err_run + 1 : 0;
    }
    if (valid && seq->words < WORDS_MAX)
        seq->words++;
    if (state == LDBM_SEQ_SIGNAL_DETECT) {
        int power_ok = 0;

        for (k = 0; k < LDBM_ADC_LANES; k++)
            power_ok |= in->power[k] >= cfg->los_thresh;
        if (in->los || !power_ok || in->stall)
            seq->signal_count = 0;
        else
            seq->signal_count += valid;
    }
    if (state == LDBM_SEQ_CMA && in->cma_restart)
        seq->dwell = 0;
    else if (state == LDBM_SEQ_DD && (in->slip_x || in->slip_y || in->snr_low))
        seq->dwell = 0;
    else if (valid && seq->dwell < DWELL_MAX)
        seq->dwell++;
    if (state == LDBM_SEQ_LOCKED) {
        long slips = in->slip_x + in->slip_y;

        if (valid && ++seq->slip_window == SLIP_WINDOW) {
            seq->slip_window = 0;
            seq->slips = slips;
        } else {
            seq->slips += slips;
        }
        if (seq->slips > SLIP_LIMIT)
            seq->slips = SLIP_LIMIT;
    }
    if (state == LDBM_SEQ_CD_SCAN && in->scan_done && !seq->scan_finished) {
        seq->scan_finished = 1;
        seq->scan_est = in->scan_est;
        seq->bank_wait = 1;
    }
    host_start = state == LDBM_SEQ_IDLE && !in->auto_mode && in->host_scan_start;
    if (host_start)
        seq->host_scan = 1;

    if (next != state || reenter)
        enter(seq, next);
    if (seq->state == LDBM_SEQ_CD_SCAN && (next != state || reenter))
        seq->host_scan = 0;

    /* registered outputs of the next clock */
    seq->out.scan_start = host_start || (seq->state == LDBM_SEQ_CD_SCAN && (next != state || reenter));
    seq->out.mimo_init = seq->state == LDBM_SEQ_CMA && (next != state || reenter);
    seq->out.ev_locked = seq->state == LDBM_SEQ_LOCKED && (next != state || reenter);
    seq->out.scan_abort = abort;
    seq->out.inc_reacq = reacq;
    seq->out.ev_lock_lost = lock_lost;
    fields_of(seq->state, &seq->out);
    seq->out.state = seq->state;
    seq->out.scan_est = seq->scan_est;
    seq->out.bank_req = seq->state == LDBM_SEQ_CD_SCAN && seq->bank_wait;
}

/* one clock at the ports: the decisions take the samples of the clock before */
void ldbm_seq_clock(ldbm_seq *seq, const ldbm_seq_cfg *cfg, const ldbm_seq_in *in)
{
    ldbm_seq_in in_q = seq->in_q;
    ldbm_seq_cfg cfg_q = seq->cfg_q;
    int host_done = in->scan_done && seq->host_scan;

    seq->in_q = *in;
    seq->cfg_q = *cfg;
    ldbm_seq_decide(seq, &cfg_q, &in_q);
    seq->out.scan_host_done = host_done;
}

void ldbm_seq_follow(const ldbm_seq *seq, ldbm_seq_out *out)
{
    *out = seq->out;
}
