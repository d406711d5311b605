#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "svdpi.h"

#include "adc_model.h"
#include "../model/ldbm.h"

#ifdef __cplusplus
extern "C" {
#endif

#define BOUNDARIES 6
#define QUEUE_WORDS 1024
#define WORD_U32 (2 * LDBM_MAX_LANES * 20 / 32)
#define BEAT_U32 (6 * LDBM_MAX_LANES * 5 / 32)
#define TR_QUEUE 1024
#define TR_HISTORY 16
#define TR_SHIFT_BASE 12
#define EVENTS 4096
#define CONTROLS 8192
/* error kind of each mimo update row, taken in the clock after its output word leaves */
#define ROW_KIND LDBM_AT_UNITS
/* loop enable of each detector block, taken in the clock its error shows */
#define TR_KIND (LDBM_AT_UNITS + 1)
#define FREQ_TRACE 65536

static const int boundary_width[BOUNDARIES] = {10, 10, 10, 12, 12, 12};
static const char *const boundary_name[BOUNDARIES] = {"ing", "cdb", "dbp", "mimo", "foe", "cpr"};

typedef struct {
    uint32_t x[WORD_U32];
    uint32_t y[WORD_U32];
    int token;
    long index;
} queued_word;

typedef struct {
    queued_word *slot;
    int head;
    int count;
    long pushed;
} word_queue;

typedef struct {
    uint32_t data[BEAT_U32];
    int user;
} queued_beat;

/* automatic mode: inputs kept in order until the design has shown the settings their words need */
enum { EV_WORD, EV_WRITE, EV_COMMIT, EV_COMMIT_NOW, EV_SCAN_EST, EV_PLACE };

typedef struct {
    int kind;
    int address;
    int data;
    int8_t raw[LDBM_ADC_LANES][LDBM_MAX_LANES];
} model_event;

typedef struct {
    int value[CONTROLS];
    int head;
    int count;
} control_queue;

typedef struct {
    int value[TR_QUEUE];
    int head;
    int count;
} value_queue;

/* symbols and hard bits of one source (rtl or model) */
typedef struct {
    long words;
    long capacity;
    ldbm_cplx *symbol;
    long llr_count;
    long llr_capacity;
    int8_t *llr;
} record;

typedef struct {
    int lanes;
    int log2_lanes;
    ldbm_chain chain;
    int sec_disp[LDBM_SECTIONS];
    int mimo_filter;
    int mimo_tap;

    word_queue queue[BOUNDARIES];
    queued_beat beat[QUEUE_WORDS];
    int beat_head;
    int beat_count;

    ldbm_fft tone_x;
    ldbm_fft tone_y;
    int tr_en;
    int kp_shift;
    int ki_shift;
    uint32_t phi;
    int32_t integ;
    int active_disp;
    int sat_before_commit;
    int tr_value[TR_QUEUE];
    int tr_head;
    int tr_count;
    int last_error;
    /* the last blocks of the detector, with the loop state before each, to redo those a commit_now
       reaches no later than their clock 1 */
    struct {
        ldbm_cplx x[LDBM_MAX_N];
        ldbm_cplx y[LDBM_MAX_N];
        uint32_t phi;
        int32_t integ;
        int updates;
    } history[TR_HISTORY];
    int history_next;
    int history_count;

    record source[2];
    char message[512];
    int dumped[BOUNDARIES];

    int deferred;
    model_event *event;
    int event_head;
    int event_count;
    control_queue control[LDBM_AT_UNITS + 2];
    int tr_swap_pending;
    value_queue model_error;
    value_queue design_error;
    value_queue design_phase;
    long tr_compared[2];
    long rows;
    long blocks;
    int commit_waiting;
    int commit_bank;
    long armed_block;
    word_queue design[BOUNDARIES];
    queued_beat *design_beat;
    int design_beat_head;
    int design_beat_count;
    long deferred_checks;
    long deferred_errors;
    long compared[BOUNDARIES + 1];
    int pol_figure[2][2][4];
    int32_t freq_trace[FREQ_TRACE];
    long freq_words;
} top_model;

static void hook(void *context, int unit);
static void deferred_fail(void *handle);
static void push_value(void *handle, value_queue *queue, int value, const char *what);

static int log2_of(int n)
{
    int bits = 0;

    while ((1 << bits) < n)
        bits++;
    return bits;
}

static int sext(uint32_t value, int width)
{
    return (int)ldbm_sext(value, width);
}

static void push_word(word_queue *queue, const ldbm_word *word, int lanes, int width, top_model *model, int which)
{
    queued_word *slot;

    if (queue->count == QUEUE_WORDS) {
        snprintf(model->message, sizeof(model->message), "%s queue overflow: the design emits no words",
                 boundary_name[which]);
        return;
    }
    slot = &queue->slot[(queue->head + queue->count) % QUEUE_WORDS];
    memset(slot, 0, sizeof(*slot));
    ldbm_pack_bus(word->x, lanes, width, slot->x);
    ldbm_pack_bus(word->y, lanes, width, slot->y);
    slot->token = word->token;
    slot->index = queue->pushed++;
    queue->count++;
}

static void clear_queues(top_model *model)
{
    int b;

    for (b = 0; b < BOUNDARIES; b++) {
        model->queue[b].head = 0;
        model->queue[b].count = 0;
        model->queue[b].pushed = 0;
    }
    model->beat_head = 0;
    model->beat_count = 0;
    model->tr_head = 0;
    model->tr_count = 0;
    for (b = 0; b < BOUNDARIES; b++) {
        model->design[b].head = 0;
        model->design[b].count = 0;
        model->design[b].pushed = 0;
    }
    model->design_beat_head = 0;
    model->design_beat_count = 0;
    model->event_head = 0;
    model->event_count = 0;
    memset(model->control, 0, sizeof(model->control));
    model->tr_swap_pending = 0;
    model->model_error.count = model->design_error.count = model->design_phase.count = 0;
    model->rows = 0;
    model->blocks = 0;
    model->commit_waiting = 0;
    model->armed_block = -1;
}

static void clear_record(record *rec)
{
    rec->words = 0;
    rec->llr_count = 0;
}

void top_model_reset(void *handle)
{
    top_model *model = (top_model *)handle;
    int s;

    ldbm_chain_init(&model->chain, model->lanes);
    for (s = 0; s < LDBM_SECTIONS; s++)
        model->sec_disp[s] = 0;
    model->mimo_filter = 0;
    model->mimo_tap = 0;
    ldbm_fft_init(&model->tone_x, model->lanes);
    ldbm_fft_init(&model->tone_y, model->lanes);
    model->tr_en = 0;
    model->kp_shift = 6;
    model->ki_shift = 14;
    model->phi = 0;
    model->integ = 0;
    model->active_disp = 0;
    model->last_error = 0;
    memset(model->dumped, 0, sizeof(model->dumped));
    clear_queues(model);
    model->freq_words = 0;
    clear_record(&model->source[0]);
    clear_record(&model->source[1]);
    model->message[0] = 0;
    if (model->deferred) {
        model->chain.hook = hook;
        model->chain.hook_context = model;
    }
}

void *top_model_new(int lanes)
{
    top_model *model = (top_model *)calloc(1, sizeof(top_model));
    int b;

    model->lanes = lanes;
    model->log2_lanes = log2_of(lanes);
    for (b = 0; b < BOUNDARIES; b++) {
        model->queue[b].slot = (queued_word *)calloc(QUEUE_WORDS, sizeof(queued_word));
        model->design[b].slot = (queued_word *)calloc(QUEUE_WORDS, sizeof(queued_word));
    }
    model->design_beat = (queued_beat *)calloc(QUEUE_WORDS, sizeof(queued_beat));
    model->event = (model_event *)calloc(EVENTS, sizeof(model_event));
    top_model_reset(model);
    return model;
}

/* symbol errors, symbols, sent polarization and lag of one output in the last analysis of a source */
int top_model_pol_figure(void *handle, int which, int pol, int item)
{
    return ((top_model *)handle)->pol_figure[which][pol][item];
}

static int push_event(top_model *model, int kind, int address, int data);
static void pump(top_model *model);

/* register writes as the interface specification defines them, full strobes only */
static void write_now(top_model *model, int address, int data)
{
    ldbm_chain *chain = &model->chain;
    ldbm_ing_cfg *ing = &chain->direct.ing;
    uint32_t d = (uint32_t)data;

    if (address >= 0x0180 && address < 0x0200) {
        int entry = (address - 0x0180) / 4;
        chain->shadow.ing.coef[entry / 8][entry % 8] = sext(d & 0xfff, 12);
        return;
    }
    if (address >= 0x0400 && address < 0x0700) {
        int s = (address - 0x0400) / 0x80;
        int offset = (address - 0x0400) % 0x80;
        ldbm_sec_cfg *sec = &chain->shadow.dbp.sec[s];

        if (offset == 0x00) {
            sec->bypass = d & 1;
            sec->taylor2 = (d >> 1) & 1;
            sec->smooth_en = (d >> 2) & 1;
            sec->taps = (d >> 8) & 31;
        } else if (offset == 0x04) {
            model->sec_disp[s] = sext(d & 0xffff, 16);
            chain->shadow.sec_disp[s] = model->sec_disp[s];
        } else if (offset == 0x08) {
            sec->gamma = d & 0xffff;
        } else if (offset == 0x0c) {
            sec->smooth = d & 0x3fffffff;
        } else if (offset >= 0x40 && offset < 0x40 + 4 * LDBM_SEC_TAPS) {
            int j = (offset - 0x40) / 4;
            sec->coef_re[j] = sext(d & 0x3ff, 10);
            sec->coef_im[j] = sext((d >> 16) & 0x3ff, 10);
        }
        return;
    }

    switch (address) {
    case 0x0014:
        if (d & 0x200)
            chain->bulk_sat = 0;
        break;
    case 0x0008:
        chain->auto_mode = d & 1;
        chain->direct.llr_en = (d >> 1) & 1;
        model->tr_en = (d >> 2) & 1;
        chain->direct.foe.foe_en = (d >> 3) & 1;
        chain->direct.cpr_en = (d >> 4) & 1;
        chain->direct.mimo.mode = (d >> 5) & 3;
        break;
    case 0x0100:
        ing->dc_en = d & 1;
        ing->iq_en = (d >> 1) & 1;
        ing->iq_adapt = (d >> 2) & 1;
        ing->dc_shift = (d >> 4) & 15;
        ing->iq_shift = (d >> 8) & 15;
        ing->clip_freeze = (d >> 16) & 255;
        ldbm_ingress_idle(&chain->ing, ing);
        break;
    case 0x0104:
        ing->log2_words = d & 15;
        break;
    case 0x0108:
        ing->los_thresh = d & 0xffff;
        ing->los_words = (d >> 16) & 0xffff;
        break;
    case 0x0110:
    case 0x0114:
        ing->host_gain[(address - 0x0110) / 4] = d & 0xfff;
        ing->host_phase[(address - 0x0110) / 4] = (d >> 16) & 0xfff;
        ldbm_ingress_idle(&chain->ing, ing);
        break;
    case 0x0140: {
        int k;
        for (k = 0; k < LDBM_ADC_LANES; k++)
            chain->shadow.ing.delay[k] = (d >> (4 * k)) & 7;
        break;
    }
    case 0x0200:
        chain->shadow.cd_disp = sext(d & 0xffff, 16);
        break;
    case 0x0204:
        chain->shadow.cd.trim = sext(d & 31, 5);
        break;
    case 0x0208:
        chain->shadow.cd.edge = d & 0x7ff;
        break;
    case 0x0220:
        model->kp_shift = d & 31;
        model->ki_shift = (d >> 8) & 31;
        break;
    case 0x0224:
        model->phi = (d & 0xffff) << 16;
        model->integ = 0;
        break;
    case 0x0800:
        chain->direct.mimo.mu_shift = d & 15;
        chain->direct.mimo.init_spike = (d >> 9) & 1;
        /* in automatic mode every INIT pulse, the host's included, comes from the design's MIMO input */
        if (((d >> 8) & 1) && !model->deferred)
            ldbm_mimo_request_init(&chain->mimo);
        break;
    case 0x0804:
        chain->shadow.mimo_taps = d & 15;
        break;
    case 0x0808:
        chain->direct.mimo.cma_r2 = d & 0xfffff;
        break;
    case 0x080c:
        chain->direct.mimo.sing_thresh = (int)(d & 0xffff);
        break;
    case 0x0818:
        chain->direct.mimo.centre_thresh = (int)(d & 0xff);
        chain->direct.mimo.centre_en = (d >> 8) & 1;
        break;
    case 0x0810:
        model->mimo_filter = d & 3;
        model->mimo_tap = (d >> 8) & 15;
        break;
    case 0x0814:
        ldbm_mimo_host_write(&chain->mimo, model->mimo_filter, model->mimo_tap, d);
        break;
    case 0x0900:
        chain->direct.foe.log2_avg = d & 15;
        chain->direct.foe.gain_shift = (d >> 8) & 15;
        chain->direct.foe.acq = (d >> 16) & 1;
        chain->direct.foe.track = (d >> 17) & 1;
        chain->direct.foe.freeze = (d >> 18) & 1;
        break;
    case 0x0904:
        ldbm_foe_write(&chain->foe, d & 0xffffff);
        break;
    case 0x090c:
        chain->direct.foe.track_gain = (d & 0xff) > LDBM_FOE_TRACK_MAX ? LDBM_FOE_TRACK_MAX : (int)(d & 0xff);
        break;
    case 0x0a00:
        chain->shadow.cpr_m1 = d & 7;
        break;
    case 0x0a04:
        chain->direct.cpr_slip = (int)(d & 0xffff);
        break;
    case 0x0b00:
        chain->shadow.format = d & 3;
        break;
    case 0x0b04:
        chain->shadow.llr_scale = d & 0xfff;
        break;
    default:
        break;
    }
}

void top_model_write(void *handle, int address, int data)
{
    top_model *model = (top_model *)handle;

    if (model->deferred && push_event(model, EV_WRITE, address, data))
        pump(model);
    else if (!model->deferred)
        write_now(model, address, data);
}

void top_model_commit(void *handle)
{
    top_model *model = (top_model *)handle;

    if (model->deferred && push_event(model, EV_COMMIT, 0, 0))
        pump(model);
    else if (!model->deferred)
        ldbm_chain_commit(&model->chain);
}

static int link_disp(const top_model *model);

static void commit_now(top_model *model)
{
    ldbm_chain_commit_now(&model->chain);
    model->active_disp = link_disp(model);
}

static void timing_block(top_model *model, const ldbm_cplx *bins_x, const ldbm_cplx *bins_y);

/* A commit_now that comes no later than clock 1 of the last blocks of the detector. Those blocks take the
   new correction in both clocks, so the loop is rewound to the oldest of them and they are run again. Their
   updates must still wait in the queue. Returns -1 when the blocks are no longer held or compared already. */
int top_model_commit_now_blocks(void *handle, int blocks)
{
    top_model *model = (top_model *)handle;
    int updates = 0;
    int oldest;
    int k;

    commit_now(model);
    if (blocks <= 0)
        return 0;
    if (blocks > model->history_count)
        return -1;
    oldest = (model->history_next - blocks + TR_HISTORY) % TR_HISTORY;
    for (k = 0; k < blocks; k++)
        updates += model->history[(oldest + k) % TR_HISTORY].updates;
    if (updates > model->tr_count)
        return -1;
    model->tr_count -= updates;
    model->phi = model->history[oldest].phi;
    model->integ = model->history[oldest].integ;
    for (k = 0; k < blocks; k++) {
        int slot = (oldest + k) % TR_HISTORY;
        int before = model->tr_count;

        model->history[slot].phi = model->phi;
        model->history[slot].integ = model->integ;
        timing_block(model, model->history[slot].x, model->history[slot].y);
        model->history[slot].updates = model->tr_count - before;
    }
    return 0;
}

/* a commit that the input stall completes at once */
void top_model_commit_now(void *handle)
{
    top_model *model = (top_model *)handle;

    if (model->deferred && push_event(model, EV_COMMIT_NOW, 0, 0))
        pump(model);
    else if (!model->deferred)
        commit_now(model);
}

/* dispersion in effect once a commit is active: the bulk after its range saturation plus the section sum */
static int link_disp(const top_model *model)
{
    return model->chain.cd_active_disp + model->chain.cd_secsum;
}

static int64_t gain_term(int error, int shift)
{
    int64_t h = shift >= 1 ? (int64_t)1 << (shift - 1) : 0;

    return ldbm_asr(((int64_t)error << 16) + h, shift);
}

/* godard detector and loop filter of the timing page, once per block */
static void timing_block(top_model *model, const ldbm_cplx *bins_x, const ldbm_cplx *bins_y)
{
    int lanes = model->lanes;
    int n = 4 * lanes;
    int log2_n = log2_of(n);
    int64_t sum = 0;
    int delta;
    int pol;
    int error;
    int64_t integ;

    for (delta = -lanes / 8; delta < lanes / 8; delta++) {
        int64_t angle = (-(int64_t)1015068 * model->active_disp * delta + ((int64_t)1 << (13 + log2_n)));
        int theta = (int)(ldbm_asr(angle, 14 + log2_n) & 1023);
        ldbm_cplx c;

        ldbm_sincos(theta, &c);
        for (pol = 0; pol < 2; pol++) {
            const ldbm_cplx *bins = pol ? bins_y : bins_x;
            ldbm_cplx u = bins[(n - lanes + delta) % n];
            ldbm_cplx v = bins[(n + lanes + delta) % n];
            int32_t pr = ldbm_round((int64_t)u.re * v.re + (int64_t)u.im * v.im, TR_SHIFT_BASE - log2_n, 16);
            int32_t pi = ldbm_round((int64_t)u.im * v.re - (int64_t)u.re * v.im, TR_SHIFT_BASE - log2_n, 16);

            sum += ldbm_round((int64_t)pr * c.im + (int64_t)pi * c.re, 10, 16);
        }
    }
    error = ldbm_round(sum, model->log2_lanes - 3, 16);
    model->last_error = error;
    if (model->deferred) {
        control_queue *queue = &model->control[TR_KIND];

        push_value(model, &model->model_error, error, "model errors");
        if (queue->count == 0) {
            snprintf(model->message, sizeof(model->message), "timing block %ld: no loop enable for the block",
                     model->tr_compared[0] + model->model_error.count);
            deferred_fail(model);
            return;
        }
        model->tr_en = queue->value[queue->head] & 1;
        queue->head = (queue->head + 1) % CONTROLS;
        queue->count--;
    }
    if (!model->tr_en)
        return;

    integ = (int64_t)model->integ + gain_term(error, model->ki_shift);
    if (integ > 2147483647LL)
        integ = 2147483647LL;
    if (integ < -2147483647LL)
        integ = -2147483647LL;
    model->integ = (int32_t)integ;
    model->phi = (uint32_t)((int64_t)model->phi + gain_term(error, model->kp_shift) + model->integ);
    if (model->tr_count < TR_QUEUE) {
        model->tr_value[(model->tr_head + model->tr_count) % TR_QUEUE] = (int)(model->phi >> 16);
        model->tr_count++;
    }
}

static void record_symbols(record *rec, const ldbm_cplx *x, const ldbm_cplx *y, int syms)
{
    if (rec->words == rec->capacity) {
        rec->capacity = rec->capacity ? 2 * rec->capacity : 4096;
        rec->symbol = (ldbm_cplx *)realloc(rec->symbol, sizeof(ldbm_cplx) * 2 * syms * rec->capacity);
    }
    memcpy(rec->symbol + 2 * syms * rec->words, x, sizeof(ldbm_cplx) * syms);
    memcpy(rec->symbol + 2 * syms * rec->words + syms, y, sizeof(ldbm_cplx) * syms);
    rec->words++;
}

static void record_llrs(record *rec, const uint32_t *beat, int count)
{
    int i;

    if (rec->llr_count + count > rec->llr_capacity) {
        rec->llr_capacity = rec->llr_capacity ? 2 * rec->llr_capacity : 1 << 18;
        rec->llr = (int8_t *)realloc(rec->llr, (size_t)rec->llr_capacity);
    }
    for (i = 0; i < count; i++)
        rec->llr[rec->llr_count++] = (int8_t)ldbm_sext(ldbm_get_bits(beat, 5 * i, 5), 5);
}

static int step_raw(top_model *model, const int32_t raw[LDBM_ADC_LANES][LDBM_MAX_LANES])
{
    ldbm_chain *chain = &model->chain;
    static ldbm_cplx bins_x[LDBM_MAX_N];
    static ldbm_cplx bins_y[LDBM_MAX_N];
    int lanes = model->lanes;
    int beats;
    int i;

    beats = ldbm_chain_step(chain, raw);
    if (chain->cd_out.count)
        model->blocks++;

    if (chain->ing_out.count) {
        const ldbm_word *word = &chain->ing_out.word[0];
        int token_x;
        int token_y;

        ldbm_fft_step(&model->tone_y, word->y, word->token, bins_y, &token_y);
        if (ldbm_fft_step(&model->tone_x, word->x, word->token, bins_x, &token_x)) {
            /* a sequencer bank swap loads the correction for the bins of its own block, as a token does */
            if (token_x || model->tr_swap_pending)
                model->active_disp = link_disp(model);
            model->tr_swap_pending = 0;
            {
                int slot = model->history_next;
                int before = model->tr_count;

                memcpy(model->history[slot].x, bins_x, sizeof(ldbm_cplx) * 4 * lanes);
                memcpy(model->history[slot].y, bins_y, sizeof(ldbm_cplx) * 4 * lanes);
                model->history[slot].phi = model->phi;
                model->history[slot].integ = model->integ;
                timing_block(model, bins_x, bins_y);
                model->history[slot].updates = model->tr_count - before;
                model->history_next = (slot + 1) % TR_HISTORY;
                if (model->history_count < TR_HISTORY)
                    model->history_count++;
            }
        }
    }

    for (i = 0; i < chain->ing_out.count; i++)
        push_word(&model->queue[0], &chain->ing_out.word[i], lanes, 10, model, 0);
    for (i = 0; i < chain->cd_out.count; i++)
        push_word(&model->queue[1], &chain->cd_out.word[i], lanes, 10, model, 1);
    for (i = 0; i < chain->dbp_out.count; i++)
        push_word(&model->queue[2], &chain->dbp_out.word[i], lanes, 10, model, 2);
    for (i = 0; i < chain->mimo_out.count; i++)
        push_word(&model->queue[3], &chain->mimo_out.word[i], lanes / 2, 12, model, 3);
    for (i = 0; i < chain->foe_out.count; i++) {
        long word = chain->foe.words - chain->foe_out.count + i;

        push_word(&model->queue[4], &chain->foe_out.word[i], lanes / 2, 12, model, 4);
        if (word < FREQ_TRACE)
            model->freq_trace[word] = (int32_t)ldbm_sext(chain->foe.freq_used[word % LDBM_FOE_QUEUE], 24);
        model->freq_words = word + 1;
    }
    for (i = 0; i < chain->cpr_out.count; i++) {
        push_word(&model->queue[5], &chain->cpr_out.word[i], lanes / 2, 12, model, 5);
        record_symbols(&model->source[1], chain->cpr_out.word[i].x, chain->cpr_out.word[i].y, lanes / 2);
    }

    for (i = 0; i < beats; i++) {
        queued_beat *slot;
        int j;

        if (model->beat_count == QUEUE_WORDS) {
            snprintf(model->message, sizeof(model->message), "beat queue overflow: the design sends no beats");
            break;
        }
        slot = &model->beat[(model->beat_head + model->beat_count) % QUEUE_WORDS];
        memset(slot, 0, sizeof(*slot));
        for (j = 0; j < 6 * lanes; j++)
            ldbm_put_bits(slot->data, 5 * j, 5, (uint64_t)(int64_t)chain->beat[i][j]);
        slot->user = chain->beat_user[i];
        model->beat_count++;
        record_llrs(&model->source[1], slot->data, 6 * lanes);
    }
    return beats;
}

/* one ADC word, returns the beats it completes (none in automatic mode, where words wait for settings) */
int top_model_step(void *handle, const svBitVecVal *xi, const svBitVecVal *xq, const svBitVecVal *yi,
                   const svBitVecVal *yq)
{
    top_model *model = (top_model *)handle;
    static int32_t raw[LDBM_ADC_LANES][LDBM_MAX_LANES];
    const svBitVecVal *bus[LDBM_ADC_LANES];
    int k;
    int l;

    bus[0] = xi;
    bus[1] = xq;
    bus[2] = yi;
    bus[3] = yq;
    for (k = 0; k < LDBM_ADC_LANES; k++)
        for (l = 0; l < model->lanes; l++)
            raw[k][l] = (int32_t)ldbm_sext(ldbm_get_bits((const uint32_t *)bus[k], 8 * l, 8), 8);
    if (!model->deferred)
        return step_raw(model, raw);

    if (push_event(model, EV_WORD, 0, 0)) {
        model_event *event = &model->event[(model->event_head + model->event_count - 1) % EVENTS];

        for (k = 0; k < LDBM_ADC_LANES; k++)
            for (l = 0; l < model->lanes; l++)
                event->raw[k][l] = (int8_t)raw[k][l];
        pump(model);
    }
    return 0;
}

const char *top_model_message(void *handle)
{
    return ((top_model *)handle)->message;
}

int top_model_pending(void *handle, int which)
{
    top_model *model = (top_model *)handle;

    if (which < BOUNDARIES)
        return model->queue[which].count;
    if (which == BOUNDARIES)
        return model->beat_count;
    return model->tr_count;
}

static void dump_word(int which, const queued_word *expect, const svBitVecVal *x, const svBitVecVal *y, int lanes,
                      int width)
{
    int pol;
    int l;

    for (pol = 0; pol < 2; pol++) {
        const uint32_t *seen = (const uint32_t *)(pol ? y : x);
        const uint32_t *want = pol ? expect->y : expect->x;

        printf("first mismatch %s word %ld %s design:", boundary_name[which], expect->index, pol ? "Y" : "X");
        for (l = 0; l < lanes; l++)
            printf(" %d%+dj", sext((uint32_t)ldbm_get_bits(seen, 2 * width * l, width), width),
                   sext((uint32_t)ldbm_get_bits(seen, 2 * width * l + width, width), width));
        printf("\nfirst mismatch %s word %ld %s model: ", boundary_name[which], expect->index, pol ? "Y" : "X");
        for (l = 0; l < lanes; l++)
            printf(" %d%+dj", sext((uint32_t)ldbm_get_bits(want, 2 * width * l, width), width),
                   sext((uint32_t)ldbm_get_bits(want, 2 * width * l + width, width), width));
        printf("\n");
    }
}

static int compare_word(top_model *model, int which, const queued_word *expect, const svBitVecVal *x,
                        const svBitVecVal *y, int token);
static void match_words(top_model *model, int which);

/* 0 when the design word equals the next model word, else 1 with a message */
int top_model_check_word(void *handle, int which, const svBitVecVal *x, const svBitVecVal *y, int token)
{
    top_model *model = (top_model *)handle;
    word_queue *queue = &model->queue[which];
    int width = boundary_width[which];
    int lanes = which < 3 ? model->lanes : model->lanes / 2;
    queued_word *expect;

    if (model->deferred) {
        word_queue *seen = &model->design[which];
        queued_word *slot;
        int words = (2 * width * lanes + 31) / 32;

        if (seen->count == QUEUE_WORDS) {
            snprintf(model->message, sizeof(model->message), "%s: %d design words wait for the model",
                     boundary_name[which], QUEUE_WORDS);
            return 1;
        }
        slot = &seen->slot[(seen->head + seen->count) % QUEUE_WORDS];
        memcpy(slot->x, x, sizeof(uint32_t) * words);
        memcpy(slot->y, y, sizeof(uint32_t) * words);
        slot->token = token;
        slot->index = seen->pushed++;
        seen->count++;
        match_words(model, which);
        return 0;
    }

    if (queue->count == 0) {
        snprintf(model->message, sizeof(model->message), "%s: word with no model word pending",
                 boundary_name[which]);
        return 1;
    }
    expect = &queue->slot[queue->head];
    queue->head = (queue->head + 1) % QUEUE_WORDS;
    queue->count--;
    return compare_word(model, which, expect, x, y, token);
}

static int compare_word(top_model *model, int which, const queued_word *expect, const svBitVecVal *x,
                        const svBitVecVal *y, int token)
{
    int width = boundary_width[which];
    int lanes = which < 3 ? model->lanes : model->lanes / 2;
    int pol;
    int l;

    if (which == 5) {
        ldbm_cplx sx[LDBM_MAX_SYMS];
        ldbm_cplx sy[LDBM_MAX_SYMS];

        ldbm_unpack_bus((const uint32_t *)x, lanes, width, sx);
        ldbm_unpack_bus((const uint32_t *)y, lanes, width, sy);
        record_symbols(&model->source[0], sx, sy, lanes);
    }

    if (token != expect->token) {
        snprintf(model->message, sizeof(model->message), "%s word %ld: token %d, model %d", boundary_name[which],
                 expect->index, token, expect->token);
        return 1;
    }
    for (pol = 0; pol < 2; pol++) {
        const uint32_t *seen = (const uint32_t *)(pol ? y : x);
        const uint32_t *want = pol ? expect->y : expect->x;

        for (l = 0; l < lanes; l++) {
            int si = sext((uint32_t)ldbm_get_bits(seen, 2 * width * l, width), width);
            int sq = sext((uint32_t)ldbm_get_bits(seen, 2 * width * l + width, width), width);
            int wi = sext((uint32_t)ldbm_get_bits(want, 2 * width * l, width), width);
            int wq = sext((uint32_t)ldbm_get_bits(want, 2 * width * l + width, width), width);

            if (si != wi || sq != wq) {
                if (!model->dumped[which])
                    dump_word(which, expect, x, y, lanes, width);
                model->dumped[which] = 1;
                snprintf(model->message, sizeof(model->message),
                         "%s word %ld %s lane %d: design (%d, %d), model (%d, %d)", boundary_name[which],
                         expect->index, pol ? "Y" : "X", l, si, sq, wi, wq);
                return 1;
            }
        }
    }
    return 0;
}

static int compare_beat(top_model *model, const queued_beat *expect, const svBitVecVal *data, int user);

int top_model_check_beat(void *handle, const svBitVecVal *data, int user)
{
    top_model *model = (top_model *)handle;
    int count = 6 * model->lanes;
    queued_beat *expect;

    record_llrs(&model->source[0], (const uint32_t *)data, count);
    if (model->beat_count == 0) {
        snprintf(model->message, sizeof(model->message), "beat with no model beat pending");
        return 1;
    }
    expect = &model->beat[model->beat_head];
    model->beat_head = (model->beat_head + 1) % QUEUE_WORDS;
    model->beat_count--;
    return compare_beat(model, expect, data, user);
}

static int compare_beat(top_model *model, const queued_beat *expect, const svBitVecVal *data, int user)
{
    int count = 6 * model->lanes;
    int i;

    if (user != expect->user) {
        snprintf(model->message, sizeof(model->message), "TUSER %d, model %d", user, expect->user);
        return 1;
    }
    for (i = 0; i < count; i++) {
        int seen = sext((uint32_t)ldbm_get_bits((const uint32_t *)data, 5 * i, 5), 5);
        int want = sext((uint32_t)ldbm_get_bits(expect->data, 5 * i, 5), 5);

        if (seen != want) {
            snprintf(model->message, sizeof(model->message), "LLR %d: design %d, model %d", i, seen, want);
            return 1;
        }
    }
    return 0;
}

/* a beat where the sink lets whole beats drop: the model beats before the first match are counted as dropped */
int top_model_check_beat_dropping(void *handle, const svBitVecVal *data, int user, int *dropped)
{
    top_model *model = (top_model *)handle;
    int count = 6 * model->lanes;
    int k;

    *dropped = 0;
    for (k = 0; k < model->beat_count; k++) {
        queued_beat *candidate = &model->beat[(model->beat_head + k) % QUEUE_WORDS];
        int i;

        if (candidate->user != user)
            continue;
        for (i = 0; i < count; i++)
            if (ldbm_get_bits(candidate->data, 5 * i, 5) != ldbm_get_bits((const uint32_t *)data, 5 * i, 5))
                break;
        if (i == count) {
            model->beat_head = (model->beat_head + k) % QUEUE_WORDS;
            model->beat_count -= k;
            *dropped = k;
            return top_model_check_beat(handle, data, user);
        }
    }
    snprintf(model->message, sizeof(model->message), "beat matches none of the %d model beats pending",
             model->beat_count);
    return 1;
}

/* model beats still pending, dropped at the end of a run with a sparse sink */
int top_model_drop_pending_beats(void *handle)
{
    top_model *model = (top_model *)handle;
    int count = model->beat_count;

    model->beat_head = (model->beat_head + count) % QUEUE_WORDS;
    model->beat_count = 0;
    return count;
}

/* next tr_phase of the loop model, -1 when none is pending */
int top_model_tr_next(void *handle)
{
    top_model *model = (top_model *)handle;
    int value;

    if (model->tr_count == 0)
        return -1;
    value = model->tr_value[model->tr_head];
    model->tr_head = (model->tr_head + 1) % TR_QUEUE;
    model->tr_count--;
    return value;
}

int top_model_tr_error(void *handle)
{
    return ((top_model *)handle)->last_error;
}

/* transmitted bits of one symbol, i bits then q bits, as the generator wrote them */
static int8_t *sent_bits;
static long sent_symbols;
static int sent_per_symbol;

int top_model_load_bits(const char *base, int bits_per_symbol)
{
    char path[600];
    FILE *file;
    long size;

    snprintf(path, sizeof(path), "%s.bits", base);
    file = fopen(path, "rb");
    if (!file)
        return -1;
    fseek(file, 0, SEEK_END);
    size = ftell(file);
    fseek(file, 0, SEEK_SET);
    free(sent_bits);
    sent_bits = (int8_t *)malloc((size_t)size);
    if (fread(sent_bits, 1, (size_t)size, file) != (size_t)size) {
        fclose(file);
        return -2;
    }
    fclose(file);
    sent_per_symbol = bits_per_symbol;
    sent_symbols = size / (2 * bits_per_symbol);
    return 0;
}

static int sent_bit(long symbol, int pol, int bit)
{
    return sent_bits[(symbol * 2 + pol) * sent_per_symbol + bit];
}

/* rotate a decided qpsk symbol (bits i, q) by quarter turns */
static void rotate_bits(int i_bit, int q_bit, int quarter, int *ri, int *rq)
{
    int re = i_bit ? -1 : 1;
    int im = q_bit ? -1 : 1;
    int k;

    for (k = 0; k < quarter; k++) {
        int t = re;
        re = -im;
        im = t;
    }
    *ri = re < 0;
    *rq = im < 0;
}

/*
 * qpsk only: for every output polarization the sent polarization, symbol lag
 * and quarter turn are found on the first symbols of the window, then snr
 * (demapper input against the sent symbols) and ber (llr signs) are taken
 * over the window.
 */
int top_model_analyse(void *handle, int which, int first_word, int last_word, double *snr_db, int *errors,
                      int *bits)
{
    top_model *model = (top_model *)handle;
    record *rec = &model->source[which];
    int syms = model->lanes / 2;
    long first = (long)first_word * syms;
    long last = (long)last_word * syms;
    double signal = 0.0;
    double noise = 0.0;
    int pol;

    *errors = 0;
    *bits = 0;
    if (sent_per_symbol != 2 || last_word > rec->words || 2 * (long)last_word * model->lanes > rec->llr_count ||
        first_word >= last_word) {
        printf("analysis %s: words %d to %d asked, %ld symbol words and %ld llrs held, %d bits per symbol\n",
               which ? "model" : "design", first_word, last_word, rec->words, rec->llr_count, sent_per_symbol);
        return -1;
    }

    for (pol = 0; pol < 2; pol++) {
        int best_match = -1;
        int best_pol = 0;
        int best_lag = 0;
        int best_quarter = 0;
        int tx;
        int lag;
        int quarter;
        long m;
        double cr = 0.0;
        double ci = 0.0;
        double power = 0.0;
        double a_re;
        double a_im;

        for (tx = 0; tx < 2; tx++)
            for (lag = -syms - 64; lag <= syms + 64; lag++)
                for (quarter = 0; quarter < 4; quarter++) {
                    int match = 0;

                    for (m = first; m < first + 512 && m < last; m++) {
                        long s = m + lag;
                        long word = m / syms;
                        long at = 2 * model->lanes * word + 2 * ((m % syms) + pol * syms);
                        int ri;
                        int rq;

                        if (s < 0 || s >= sent_symbols)
                            continue;
                        rotate_bits(rec->llr[at] < 0, rec->llr[at + 1] < 0, quarter, &ri, &rq);
                        match += (ri == sent_bit(s, tx, 0)) + (rq == sent_bit(s, tx, 1));
                    }
                    if (match > best_match) {
                        best_match = match;
                        best_pol = tx;
                        best_lag = lag;
                        best_quarter = quarter;
                    }
                }

        /* least-squares gain of the rotated symbols against the sent ones */
        for (m = first; m < last; m++) {
            long s = m + best_lag;
            long word = m / syms;
            ldbm_cplx z = rec->symbol[2 * syms * word + pol * syms + m % syms];
            double zr = z.re;
            double zi = z.im;
            double tr;
            double ti;
            long at = 2 * model->lanes * word + 2 * ((m % syms) + pol * syms);
            int ri;
            int rq;
            int k;

            if (s < 0 || s >= sent_symbols)
                continue;
            for (k = 0; k < best_quarter; k++) {
                double t = zr;
                zr = -zi;
                zi = t;
            }
            tr = sent_bit(s, best_pol, 0) ? -1.0 : 1.0;
            ti = sent_bit(s, best_pol, 1) ? -1.0 : 1.0;
            cr += zr * tr + zi * ti;
            ci += zi * tr - zr * ti;
            power += tr * tr + ti * ti;

            rotate_bits(rec->llr[at] < 0, rec->llr[at + 1] < 0, best_quarter, &ri, &rq);
            *errors += (ri != sent_bit(s, best_pol, 0)) + (rq != sent_bit(s, best_pol, 1));
            *bits += 2;
        }
        a_re = cr / power;
        a_im = ci / power;
        for (m = first; m < last; m++) {
            long s = m + best_lag;
            long word = m / syms;
            ldbm_cplx z = rec->symbol[2 * syms * word + pol * syms + m % syms];
            double zr = z.re;
            double zi = z.im;
            double tr;
            double ti;
            int k;

            if (s < 0 || s >= sent_symbols)
                continue;
            for (k = 0; k < best_quarter; k++) {
                double t = zr;
                zr = -zi;
                zi = t;
            }
            tr = sent_bit(s, best_pol, 0) ? -1.0 : 1.0;
            ti = sent_bit(s, best_pol, 1) ? -1.0 : 1.0;
            zr -= a_re * tr - a_im * ti;
            zi -= a_re * ti + a_im * tr;
            noise += zr * zr + zi * zi;
        }
        signal += (a_re * a_re + a_im * a_im) * power;
        printf("analysis %s pol %c: sent pol %c, lag %d symbols, quarter turns %d\n", which ? "model" : "design",
               pol ? 'Y' : 'X', best_pol ? 'Y' : 'X', best_lag, best_quarter);
    }
    *snr_db = noise > 0.0 ? 10.0 * log10(signal / noise) : 99.0;
    return 0;
}

/* records a design beat without a comparison, for the bit count of an automatic-mode run */
void top_model_record_beat(void *handle, const svBitVecVal *data)
{
    top_model *model = (top_model *)handle;

    record_llrs(&model->source[0], (const uint32_t *)data, 6 * model->lanes);
}

/* records a design word of the CPR output without a comparison, for the figures of an automatic-mode run */
void top_model_record_word(void *handle, const svBitVecVal *x, const svBitVecVal *y)
{
    top_model *model = (top_model *)handle;
    int syms = model->lanes / 2;
    ldbm_cplx sx[LDBM_MAX_SYMS];
    ldbm_cplx sy[LDBM_MAX_SYMS];

    ldbm_unpack_bus((const uint32_t *)x, syms, 12, sx);
    ldbm_unpack_bus((const uint32_t *)y, syms, 12, sy);
    record_symbols(&model->source[0], sx, sy, syms);
}

/* symbol words recorded of the design (0) or the model (1) */
int top_model_record_words(void *handle, int which)
{
    return (int)((top_model *)handle)->source[which & 1].words;
}

/* hard bits of one symbol from its llrs, turned by quarter turns: j*(i + jq) = -q + ji */
static void turn_bits(const int8_t *llr, int per_axis, int quarter, int *bits)
{
    int k;
    int turn;

    for (k = 0; k < 2 * per_axis; k++)
        bits[k] = llr[k] < 0;
    for (turn = 0; turn < quarter; turn++) {
        int i_bits[3];

        for (k = 0; k < per_axis; k++)
            i_bits[k] = bits[k];
        for (k = 0; k < per_axis; k++)
            bits[k] = bits[per_axis + k];
        bits[0] = !bits[0];
        for (k = 0; k < per_axis; k++)
            bits[per_axis + k] = i_bits[k];
    }
}

/*
 * bit errors of the recorded design llrs from llr word first_word to last_word after beat base_beat, any format:
 * the sent polarization, the symbol lag (searched within span of guess) and the quarter turn
 * are found on the first 512 symbols of each output polarization
 */
int top_model_llr_ber(void *handle, int base_beat, int first_word, int last_word, int guess, int span, int *errors,
                      int *bits)
{
    top_model *model = (top_model *)handle;
    record *rec = &model->source[0];
    int syms = model->lanes / 2;
    int per_axis = sent_per_symbol / 2;
    int per_word = 2 * syms * sent_per_symbol;
    long first = (long)first_word * syms;
    long last = (long)last_word * syms;
    const int8_t *llr = rec->llr + (long)base_beat * 6 * model->lanes;
    int pol;

    *errors = 0;
    *bits = 0;
    if ((long)base_beat * 6 * model->lanes + (long)last_word * per_word > rec->llr_count || first_word >= last_word || per_axis < 1 || per_axis > 3) {
        printf("bit count: words %d to %d asked, %ld llrs held\n", first_word, last_word, rec->llr_count);
        return -1;
    }
    for (pol = 0; pol < 2; pol++) {
        int best_match = -1;
        int best_tx = 0;
        long best_lag = 0;
        int best_quarter = 0;
        int tx;
        long lag;
        int quarter;
        long m;

        for (tx = 0; tx < 2; tx++)
            for (lag = (long)guess - span; lag <= (long)guess + span; lag++)
                for (quarter = 0; quarter < 4; quarter++) {
                    int match = 0;

                    for (m = first; m < first + 512 && m < last; m++) {
                        long s = m + lag;
                        long at = (m / syms) * per_word + (pol * syms + m % syms) * sent_per_symbol;
                        int hard[6];
                        int k;

                        if (s < 0 || s >= sent_symbols)
                            continue;
                        turn_bits(llr + at, per_axis, quarter, hard);
                        for (k = 0; k < sent_per_symbol; k++)
                            match += hard[k] == sent_bit(s, tx, k);
                    }
                    if (match > best_match) {
                        best_match = match;
                        best_tx = tx;
                        best_lag = lag;
                        best_quarter = quarter;
                    }
                }

        for (m = first; m < last; m++) {
            long s = m + best_lag;
            long at = (m / syms) * per_word + (pol * syms + m % syms) * sent_per_symbol;
            int hard[6];
            int k;

            if (s < 0 || s >= sent_symbols)
                continue;
            turn_bits(llr + at, per_axis, best_quarter, hard);
            for (k = 0; k < sent_per_symbol; k++)
                *errors += hard[k] != sent_bit(s, best_tx, k);
            *bits += sent_per_symbol;
        }
        printf("bit count pol %c: sent pol %c, lag %ld symbols, quarter turns %d\n", pol ? 'Y' : 'X',
               best_tx ? 'Y' : 'X', best_lag, best_quarter);
    }
    return 0;
}

/* restarts, slips on x and slips on y, partial beats dropped, counted by the model, and the sticky IRQ_STATUS.BULK_SAT */
/* NCO frequency used by FOE word n since reset, or INT32_MIN where no such word was kept */
int top_model_freq(void *handle, int word)
{
    top_model *model = (top_model *)handle;

    if (word < 0 || word >= FREQ_TRACE || word >= model->freq_words)
        return INT32_MIN;
    return model->freq_trace[word];
}

/* FOE_FREQ, FOE_TRACK_SUM and the FOE words so far, as the model holds them */
int top_model_foe_status(void *handle, int which)
{
    ldbm_foe *foe = &((top_model *)handle)->chain.foe;

    if (which == 2)
        return (int)foe->words;
    return which ? (int)foe->track_sum : (int)foe->freq;
}

int top_model_count(void *handle, int which)
{
    ldbm_chain *chain = &((top_model *)handle)->chain;

    if (which == 0)
        return (int)chain->mimo.restarts;
    if (which == 3)
        return (int)chain->pack.partial_drops;
    if (which == 4)
        return chain->bulk_sat;
    return (int)chain->cpr.slip_total[which == 1 ? 0 : 1];
}

/* odd level of one axis from its gray bits, sign bit first */
static int axis_level(long symbol, int pol, int first, int bits_per_axis)
{
    static const int magnitude[3][4] = {{1, 1, 1, 1}, {3, 1, 3, 1}, {7, 5, 1, 3}};
    int index = 0;
    int level;
    int b;

    for (b = 1; b < bits_per_axis; b++)
        index = 2 * index + sent_bit(symbol, pol, first + b);
    level = magnitude[bits_per_axis - 1][index];
    return sent_bit(symbol, pol, first) ? -level : level;
}

/* correlation of output polarization pol with sent polarization tx at a symbol lag, over [from, to) */
static void correlate_sent(const record *rec, int syms, int pol, int tx, long lag, long from, long to,
                           int bits_per_axis, double *sum_re, double *sum_im)
{
    long m;

    *sum_re = 0.0;
    *sum_im = 0.0;
    for (m = from; m < to; m++) {
        long s = m + lag;
        long word = m / syms;
        ldbm_cplx z = rec->symbol[2 * syms * word + pol * syms + m % syms];
        int a_i;
        int a_q;

        if (s < 0 || s >= sent_symbols)
            continue;
        a_i = axis_level(s, tx, 0, bits_per_axis);
        a_q = axis_level(s, tx, bits_per_axis, bits_per_axis);
        *sum_re += z.re * a_i + z.im * a_q;
        *sum_im += z.im * a_i - z.re * a_q;
    }
}

static int decide_level(double value, int levels)
{
    int k = (int)floor(value / 2.0);

    if (k < -levels)
        k = -levels;
    if (k > levels - 1)
        k = levels - 1;
    return 2 * k + 1;
}

/*
 * any format: the sent polarization and symbol lag of every output polarization are
 * found on the first symbols of the window, the quarter turn is resolved for every
 * block of 64 symbols against the sent symbols, and one gain per polarization is
 * fitted. turns counts the changes of the quarter turn between blocks.
 */
int top_model_analyse_any(void *handle, int which, int first_word, int last_word, int format, double *snr_db,
                          int *symbol_errors, int *symbols, int *turns, int *distinct)
{
    static const int grid_of[3] = {512, 256, 128};
    top_model *model = (top_model *)handle;
    record *rec = &model->source[which];
    int syms = model->lanes / 2;
    int bits_per_axis = format + 1;
    int levels = 1 << format;
    double grid = grid_of[format];
    long first = (long)first_word * syms;
    long last = (long)last_word * syms;
    double signal = 0.0;
    double noise = 0.0;
    int chosen[2] = {0, 0};
    int pol;

    *symbol_errors = 0;
    *symbols = 0;
    *turns = 0;
    if (sent_per_symbol != 2 * bits_per_axis || last_word > rec->words || first_word >= last_word) {
        printf("analysis %s: words %d to %d asked, %ld symbol words held, %d bits per symbol for format %d\n",
               which ? "model" : "design", first_word, last_word, rec->words, sent_per_symbol, format);
        return -1;
    }

    for (pol = 0; pol < 2; pol++) {
        double best_match = -1.0;
        int best_pol = 0;
        int best_lag = 0;
        int last_quarter = -1;
        double cr = 0.0;
        double ci = 0.0;
        double power = 0.0;
        double a_re;
        double a_im;
        int pol_errors = *symbol_errors;
        int pol_symbols = *symbols;
        int tx;
        int lag;
        long m;
        long block;

        /* polarization and lag by the magnitude of the correlation, which ignores the quarter turn */
        for (tx = 0; tx < 2; tx++)
            for (lag = -syms - 64; lag <= syms + 64; lag++) {
                double sum_re;
                double sum_im;

                correlate_sent(rec, syms, pol, tx, lag, first, first + 512 < last ? first + 512 : last,
                               bits_per_axis, &sum_re, &sum_im);
                if (sum_re * sum_re + sum_im * sum_im > best_match) {
                    best_match = sum_re * sum_re + sum_im * sum_im;
                    best_pol = tx;
                    best_lag = lag;
                }
            }
        chosen[pol] = best_pol;

        /* quarter turn per block, then the gain over the window */
        for (block = first; block < last; block += 64) {
            double sum_re;
            double sum_im;
            int quarter;

            correlate_sent(rec, syms, pol, best_pol, best_lag, block, block + 64 < last ? block + 64 : last,
                           bits_per_axis, &sum_re, &sum_im);
            quarter = ((int)floor(atan2(sum_im, sum_re) / (M_PI / 2.0) + 0.5) + 4) % 4;
            if (last_quarter >= 0 && quarter != last_quarter)
                (*turns)++;
            last_quarter = quarter;

            for (m = block; m < block + 64 && m < last; m++) {
                long s = m + best_lag;
                long word = m / syms;
                ldbm_cplx z = rec->symbol[2 * syms * word + pol * syms + m % syms];
                double zr = z.re;
                double zi = z.im;
                int k;

                if (s < 0 || s >= sent_symbols)
                    continue;
                for (k = 0; k < quarter; k++) {
                    double t = zr;

                    zr = zi;
                    zi = -t;
                }
                rec->symbol[2 * syms * word + pol * syms + m % syms].re = (int32_t)zr;
                rec->symbol[2 * syms * word + pol * syms + m % syms].im = (int32_t)zi;
            }
        }

        for (m = first; m < last; m++) {
            long s = m + best_lag;
            long word = m / syms;
            ldbm_cplx z = rec->symbol[2 * syms * word + pol * syms + m % syms];
            int a_i;
            int a_q;

            if (s < 0 || s >= sent_symbols)
                continue;
            a_i = axis_level(s, best_pol, 0, bits_per_axis);
            a_q = axis_level(s, best_pol, bits_per_axis, bits_per_axis);
            cr += z.re * a_i + z.im * a_q;
            ci += z.im * a_i - z.re * a_q;
            power += a_i * a_i + a_q * a_q;
            *symbol_errors += decide_level(z.re / grid, levels) != a_i || decide_level(z.im / grid, levels) != a_q;
            (*symbols)++;
        }
        model->pol_figure[which][pol][0] = *symbol_errors - pol_errors;
        model->pol_figure[which][pol][1] = *symbols - pol_symbols;
        model->pol_figure[which][pol][2] = best_pol;
        model->pol_figure[which][pol][3] = best_lag;
        a_re = cr / power;
        a_im = ci / power;
        for (m = first; m < last; m++) {
            long s = m + best_lag;
            long word = m / syms;
            ldbm_cplx z = rec->symbol[2 * syms * word + pol * syms + m % syms];
            int a_i;
            int a_q;
            double e_re;
            double e_im;

            if (s < 0 || s >= sent_symbols)
                continue;
            a_i = axis_level(s, best_pol, 0, bits_per_axis);
            a_q = axis_level(s, best_pol, bits_per_axis, bits_per_axis);
            e_re = z.re - (a_re * a_i - a_im * a_q);
            e_im = z.im - (a_re * a_q + a_im * a_i);
            noise += e_re * e_re + e_im * e_im;
        }
        signal += (a_re * a_re + a_im * a_im) * power;
    }
    *distinct = chosen[0] != chosen[1];
    *snr_db = noise > 0.0 ? 10.0 * log10(signal / noise) : 99.0;
    return 0;
}

static int push_event(top_model *model, int kind, int address, int data)
{
    model_event *event;

    if (model->event_count == EVENTS) {
        model->deferred_errors++;
        printf("automatic mode: more than %d inputs wait for the settings of their words\n", EVENTS);
        return 0;
    }
    event = &model->event[(model->event_head + model->event_count) % EVENTS];
    event->kind = kind;
    event->address = address;
    event->data = data;
    model->event_count++;
    return 1;
}

static void deferred_fail(void *handle)
{
    top_model *model = (top_model *)handle;

    model->deferred_errors++;
    if (model->deferred_errors <= 20)
        printf("automatic mode: %s\n", model->message);
}

/* settings of the next word of a unit, as the sequencer model and the host writes give them at its clock */
static void hook(void *context, int unit)
{
    static const char *const unit_name[LDBM_AT_UNITS] = {"bulk cd", "mimo", "foe", "cpr", "packer"};
    top_model *model = (top_model *)context;
    ldbm_chain *chain = &model->chain;
    control_queue *queue = &model->control[unit];
    int value;

    /* one entry a block, taken before its first word */
    if (unit == LDBM_AT_CD) {
        if (model->armed_block == model->blocks)
            return;
        model->armed_block = model->blocks;
    }
    /* the first two cpr words fill the look-ahead and leave nothing */
    if (unit == LDBM_AT_CPR && chain->cpr.count < 2)
        return;
    /* rows are used 96 words after they are formed, long after the design has shown their kind */
    while (unit == LDBM_AT_MIMO && model->control[ROW_KIND].count && model->rows < chain->mimo.outputs) {
        control_queue *kinds = &model->control[ROW_KIND];

        ldbm_mimo_row_cfg(&chain->mimo, model->rows++, kinds->value[kinds->head] & 3, chain->direct.mimo.cma_r2);
        kinds->head = (kinds->head + 1) % CONTROLS;
        kinds->count--;
    }
    if (queue->count == 0) {
        snprintf(model->message, sizeof(model->message), "%s: no setting for the word", unit_name[unit]);
        deferred_fail(model);
        return;
    }
    value = queue->value[queue->head];
    queue->head = (queue->head + 1) % CONTROLS;
    queue->count--;

    switch (unit) {
    case LDBM_AT_CD:
        if (value & 4) {
            chain->scan_est = (int)ldbm_sext((uint32_t)value >> 16, 16);
            if (ldbm_chain_bank_update(chain)) {
                model->tr_swap_pending = 1;
            } else {
                snprintf(model->message, sizeof(model->message),
                         "bulk cd block %ld: the design swapped the bank, the model target %d is already active",
                         model->blocks, chain->cd_active_disp);
                deferred_fail(model);
            }
        }
        break;
    case LDBM_AT_MIMO:
        chain->direct.mimo.mode = value & 3;
        if (value & 4)
            ldbm_mimo_request_init(&chain->mimo);
        break;
    case LDBM_AT_FOE:
        chain->direct.foe.foe_en = value & 1;
        chain->direct.foe.acq = (value >> 1) & 1;
        chain->direct.foe.track = (value >> 3) & 1;
        chain->direct.foe.freeze = 0;
        break;
    case LDBM_AT_CPR:
        chain->direct.cpr_en = value & 1;
        break;
    default:
        chain->direct.llr_en = value & 1;
        break;
    }
}

/* a word is stepped once every unit holds the settings of the words it may produce */
static int settings_ready(const top_model *model)
{
    int unit;

    if (model->armed_block != model->blocks && model->control[LDBM_AT_CD].count == 0)
        return 0;
    for (unit = LDBM_AT_MIMO; unit < LDBM_AT_UNITS; unit++)
        if (model->control[unit].count < 2)
            return 0;
    return 1;
}

static void match_words(top_model *model, int which)
{
    word_queue *mine = &model->queue[which];
    word_queue *seen = &model->design[which];

    while (mine->count && seen->count) {
        const queued_word *expect = &mine->slot[mine->head];
        const queued_word *got = &seen->slot[seen->head];

        mine->head = (mine->head + 1) % QUEUE_WORDS;
        mine->count--;
        seen->head = (seen->head + 1) % QUEUE_WORDS;
        seen->count--;
        model->deferred_checks++;
        model->compared[which]++;
        if (compare_word(model, which, expect, (const svBitVecVal *)got->x, (const svBitVecVal *)got->y,
                         got->token))
            deferred_fail(model);
    }
}

static void match_beats(top_model *model)
{
    while (model->beat_count && model->design_beat_count) {
        const queued_beat *expect = &model->beat[model->beat_head];
        const queued_beat *got = &model->design_beat[model->design_beat_head];

        model->beat_head = (model->beat_head + 1) % QUEUE_WORDS;
        model->beat_count--;
        model->design_beat_head = (model->design_beat_head + 1) % QUEUE_WORDS;
        model->design_beat_count--;
        model->deferred_checks++;
        model->compared[BOUNDARIES]++;
        if (compare_beat(model, expect, (const svBitVecVal *)got->data, got->user))
            deferred_fail(model);
    }
}

static void push_value(void *handle, value_queue *queue, int value, const char *what)
{
    top_model *model = (top_model *)handle;

    if (queue->count == TR_QUEUE) {
        snprintf(model->message, sizeof(model->message), "timing: %d %s wait for a comparison", TR_QUEUE, what);
        deferred_fail(model);
        return;
    }
    queue->value[(queue->head + queue->count) % TR_QUEUE] = value;
    queue->count++;
}

static int pop_value(value_queue *queue)
{
    int value = queue->value[queue->head];

    queue->head = (queue->head + 1) % TR_QUEUE;
    queue->count--;
    return value;
}

/* TR_ERR of every block and tr_phase of every loop update against the design, in order */
static void match_timing(top_model *model)
{
    while (model->model_error.count && model->design_error.count) {
        int want = pop_value(&model->model_error);
        int seen = pop_value(&model->design_error);

        model->deferred_checks++;
        model->tr_compared[0]++;
        if (seen != want) {
            snprintf(model->message, sizeof(model->message), "timing block %ld: TR_ERR %d, model %d",
                     model->tr_compared[0] - 1, seen, want);
            deferred_fail(model);
        }
    }
    while (model->tr_count && model->design_phase.count) {
        int seen = pop_value(&model->design_phase);
        int want = model->tr_value[model->tr_head];

        model->tr_head = (model->tr_head + 1) % TR_QUEUE;
        model->tr_count--;
        model->deferred_checks++;
        model->tr_compared[1]++;
        if ((seen & 0xffff) != (want & 0xffff)) {
            snprintf(model->message, sizeof(model->message), "loop update %ld: tr_phase %04x, model %04x",
                     model->tr_compared[1] - 1, seen & 0xffff, want & 0xffff);
            deferred_fail(model);
        }
    }
}

static void pump(top_model *model)
{
    static int32_t raw[LDBM_ADC_LANES][LDBM_MAX_LANES];
    int b;

    while (model->event_count) {
        model_event *event = &model->event[model->event_head];

        if (event->kind == EV_WORD) {
            int k;
            int l;

            if (!settings_ready(model))
                break;
            for (k = 0; k < LDBM_ADC_LANES; k++)
                for (l = 0; l < model->lanes; l++)
                    raw[k][l] = event->raw[k][l];
            step_raw(model, raw);
        } else if (event->kind == EV_WRITE) {
            write_now(model, event->address, event->data);
        } else if (event->kind == EV_COMMIT) {
            int active = model->chain.cd_active_disp;

            /* the token waits for the PLACE of this commit, which depends on a bank being generated */
            model->sat_before_commit = model->chain.bulk_sat;
            ldbm_chain_commit(&model->chain);
            model->chain.commit_pending = 0;
            model->commit_waiting = 1;
            model->commit_bank = model->chain.cd_active_disp != active;
        } else if (event->kind == EV_PLACE) {
            if (model->commit_waiting && event->data == model->commit_bank) {
                model->chain.commit_pending = 1;
                model->commit_waiting = 0;
            }
        } else if (event->kind == EV_COMMIT_NOW) {
            commit_now(model);
            model->commit_waiting = 0;
        } else {
            model->chain.scan_est = event->data;
            /* a new estimate while a host commit waits for its bank restarts the generator with the new
               bulk dispersion (interface specification, Access rules) */
            if (model->commit_waiting && model->commit_bank && model->chain.auto_mode) {
                int saturated;
                int target = ldbm_chain_bulk_target(&model->chain, &saturated);

                /* the flag follows the value that the restarted generator completes with */
                model->chain.bulk_sat = model->sat_before_commit | saturated;
                if (target != model->chain.cd_active_disp) {
                    ldbm_cd_gen_start(&model->chain.cd);
                    ldbm_cd_gen_done(&model->chain.cd, target);
                    model->chain.cd_active_disp = target;
                }
            }
        }
        model->event_head = (model->event_head + 1) % EVENTS;
        model->event_count--;
    }
    for (b = 0; b < BOUNDARIES; b++)
        match_words(model, b);
    match_beats(model);
    match_timing(model);
}

/* automatic mode: the sequencer-owned settings of each word come from the sequencer model, at the clock the
   word reaches its unit */
void top_model_defer(void *handle)
{
    top_model *model = (top_model *)handle;

    model->deferred = 1;
    model->chain.hook = hook;
    model->chain.hook_context = model;
    model->armed_block = -1;
}

/* one entry per word of a unit, or per block for the bulk cd: value, mark at bit 2, scan estimate above */
void top_model_control(void *handle, int unit, int value)
{
    top_model *model = (top_model *)handle;
    control_queue *queue = &model->control[unit];

    if (queue->count == CONTROLS) {
        snprintf(model->message, sizeof(model->message), "unit %d: %d settings wait for the model", unit,
                 CONTROLS);
        deferred_fail(model);
        return;
    }
    queue->value[(queue->head + queue->count) % CONTROLS] = value;
    queue->count++;
    pump(model);
}

/* the sequencer's SCAN_EST, which a later commit in automatic mode derives the bulk dispersion from */
void top_model_scan_est(void *handle, int value)
{
    top_model *model = (top_model *)handle;

    if (!model->deferred)
        model->chain.scan_est = value;
    else if (push_event(model, EV_SCAN_EST, 0, value))
        pump(model);
}

/* the clock in which PLACE would start for a commit without (0) or with (1) a bank */
void top_model_place(void *handle, int bank)
{
    top_model *model = (top_model *)handle;

    if (model->deferred && push_event(model, EV_PLACE, 0, bank))
        pump(model);
}

/* automatic mode: the loop enable of each detector block (kind 0), and the design's TR_ERR of each block (1)
   and tr_phase of each loop update (2) */
void top_model_defer_timing(void *handle, int kind, int value)
{
    top_model *model = (top_model *)handle;

    if (!model->deferred)
        return;
    if (kind == 0) {
        control_queue *queue = &model->control[TR_KIND];

        if (queue->count == CONTROLS) {
            snprintf(model->message, sizeof(model->message), "timing: %d settings wait for the model", CONTROLS);
            deferred_fail(model);
            return;
        }
        queue->value[(queue->head + queue->count) % CONTROLS] = value;
        queue->count++;
        pump(model);
        return;
    }
    push_value(model, kind == 1 ? &model->design_error : &model->design_phase, value,
               kind == 1 ? "design errors" : "design phases");
    match_timing(model);
}

void top_model_defer_beat(void *handle, const svBitVecVal *data, int user)
{
    top_model *model = (top_model *)handle;
    queued_beat *slot;

    if (model->design_beat_count == QUEUE_WORDS) {
        snprintf(model->message, sizeof(model->message), "%d design beats wait for the model", QUEUE_WORDS);
        deferred_fail(model);
        return;
    }
    slot = &model->design_beat[(model->design_beat_head + model->design_beat_count) % QUEUE_WORDS];
    memcpy(slot->data, data, sizeof(uint32_t) * ((30 * model->lanes + 31) / 32));
    slot->user = user;
    model->design_beat_count++;
    match_beats(model);
}

/* 0 compares, 1 mismatches, 2 inputs still waiting, 3 to 9 design words and beats still waiting,
   10 to 16 words and beats compared, 17 TR_ERR values and 18 loop updates compared */
int top_model_deferred_count(void *handle, int which)
{
    top_model *model = (top_model *)handle;

    if (which == 0)
        return (int)model->deferred_checks;
    if (which == 1)
        return (int)model->deferred_errors;
    if (which == 2)
        return model->event_count;
    if (which < 3 + BOUNDARIES)
        return model->design[which - 3].count;
    if (which == 3 + BOUNDARIES)
        return model->design_beat_count;
    if (which > 4 + 2 * BOUNDARIES)
        return (int)model->tr_compared[which - 5 - 2 * BOUNDARIES];
    return (int)model->compared[which - 4 - BOUNDARIES];
}

/* the chain itself, for testbenches that look at more of its boundaries */
void *top_model_chain(void *handle)
{
    return &((top_model *)handle)->chain;
}

#ifdef __cplusplus
}
#endif
