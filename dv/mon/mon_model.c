#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "svdpi.h"

#include "../model/ldbm.h"

#ifdef __cplusplus
extern "C" {
#endif

#define HISTORY 2048
#define LOG_CLOCKS 256

void *top_model_chain(void *handle);

typedef struct {
    ldbm_cplx x[LDBM_MAX_LANES];
    ldbm_cplx y[LDBM_MAX_LANES];
    int token;
    int format;
    int8_t llr[LDBM_MAX_LLRS];
} tap_word;

typedef struct {
    tap_word *slot;
    long pushed;
    long taken;
} tap_history;

/* what the capture shows in one clock */
typedef struct {
    long clock;
    int busy;
    int done;
    int ev_done;
} cap_view;

typedef struct {
    int lanes;
    void *top;
    tap_history tap[LDBM_CAP_TAPS];
    ldbm_pmon pmon;
    long pmon_taken;
    ldbm_capture cap;
    long cap_index[LDBM_CAP_WORDS];
    cap_view view[LOG_CLOCKS];
    long done_clock;
    int strict_taps;
    char message[256];
} mon_model;

static ldbm_chain *chain_of(mon_model *mon)
{
    return (ldbm_chain *)top_model_chain(mon->top);
}

void mon_reset(void *handle)
{
    mon_model *mon = (mon_model *)handle;
    int t;

    for (t = 0; t < LDBM_CAP_TAPS; t++)
        mon->tap[t].pushed = mon->tap[t].taken = 0;
    ldbm_pmon_init(&mon->pmon, mon->lanes);
    mon->pmon_taken = 0;
    ldbm_capture_reset(&mon->cap);
    for (t = 0; t < LOG_CLOCKS; t++)
        mon->view[t].clock = -1;
    mon->done_clock = -1;
    mon->message[0] = 0;
}

void *mon_new(int lanes, void *top)
{
    mon_model *mon = (mon_model *)calloc(1, sizeof(mon_model));
    int t;

    mon->lanes = lanes;
    mon->top = top;
    for (t = 0; t < LDBM_CAP_TAPS; t++)
        mon->tap[t].slot = (tap_word *)calloc(HISTORY, sizeof(tap_word));
    ldbm_capture_init(&mon->cap, lanes);
    mon->strict_taps = (1 << LDBM_CAP_TAPS) - 1;
    mon_reset(mon);
    return mon;
}

/* taps whose model words must keep pace with the design, bit t for tap t */
void mon_strict_taps(void *handle, int mask)
{
    ((mon_model *)handle)->strict_taps = mask;
}

static tap_word *push_slot(mon_model *mon, int tap)
{
    tap_history *history = &mon->tap[tap];
    tap_word *slot = &history->slot[history->pushed % HISTORY];

    if (history->pushed - history->taken >= HISTORY && ((mon->strict_taps >> tap) & 1))
        snprintf(mon->message, sizeof(mon->message), "tap %d history overflow", tap);
    history->pushed++;
    return slot;
}

static void push_word(mon_model *mon, int tap, const ldbm_word *word, int format)
{
    tap_word *slot = push_slot(mon, tap);

    memcpy(slot->x, word->x, sizeof(slot->x));
    memcpy(slot->y, word->y, sizeof(slot->y));
    slot->token = word->token;
    slot->format = format;
}

/* after each top_model_step: the ADC word and every boundary word it brought out */
void mon_step(void *handle, const svBitVecVal *xi, const svBitVecVal *xq, const svBitVecVal *yi,
              const svBitVecVal *yq)
{
    mon_model *mon = (mon_model *)handle;
    ldbm_chain *chain = chain_of(mon);
    tap_word *adc = push_slot(mon, LDBM_CAP_ADC);
    int l;
    int i;
    int s;

    for (l = 0; l < mon->lanes; l++) {
        adc->x[l].re = (int32_t)ldbm_sext(ldbm_get_bits((const uint32_t *)xi, 8 * l, 8), 8);
        adc->x[l].im = (int32_t)ldbm_sext(ldbm_get_bits((const uint32_t *)xq, 8 * l, 8), 8);
        adc->y[l].re = (int32_t)ldbm_sext(ldbm_get_bits((const uint32_t *)yi, 8 * l, 8), 8);
        adc->y[l].im = (int32_t)ldbm_sext(ldbm_get_bits((const uint32_t *)yq, 8 * l, 8), 8);
    }
    adc->token = 0;

    for (i = 0; i < chain->ing_out.count; i++)
        push_word(mon, LDBM_CAP_ING, &chain->ing_out.word[i], 0);
    for (i = 0; i < chain->cd_out.count; i++)
        push_word(mon, LDBM_CAP_CDB, &chain->cd_out.word[i], 0);
    for (s = 0; s < LDBM_SECTIONS; s++)
        for (i = 0; i < chain->sec_out[s].count; i++)
            push_word(mon, LDBM_CAP_SEC0 + s, &chain->sec_out[s].word[i], 0);
    for (i = 0; i < chain->mimo_out.count; i++)
        push_word(mon, LDBM_CAP_MIMO, &chain->mimo_out.word[i], 0);
    for (i = 0; i < chain->foe_out.count; i++)
        push_word(mon, LDBM_CAP_FOE, &chain->foe_out.word[i], 0);
    for (i = 0; i < chain->cpr_out.count; i++) {
        tap_word *llr;

        /* the shadow cannot change while a token travels, so it holds the format the token brings */
        push_word(mon, LDBM_CAP_CPR, &chain->cpr_out.word[i], chain->shadow.format);
        llr = push_slot(mon, LDBM_CAP_LLR);
        memcpy(llr->llr, chain->llr_word[i], sizeof(llr->llr));
        llr->format = chain->llr_format[i];
        llr->token = chain->cpr_out.word[i].token;
    }
}

/* the message of the last failure, once */
const char *mon_message(void *handle)
{
    mon_model *mon = (mon_model *)handle;
    static char last[256];

    memcpy(last, mon->message, sizeof(last));
    mon->message[0] = 0;
    return last;
}

/* words of a tap that the model has given and the design has not yet */
int mon_pending(void *handle, int tap)
{
    mon_model *mon = (mon_model *)handle;

    return (int)(mon->tap[tap].pushed - mon->tap[tap].taken);
}

static tap_word *take_word(mon_model *mon, int tap, long *index)
{
    tap_history *history = &mon->tap[tap];

    *index = history->taken;
    if (history->taken >= history->pushed) {
        history->taken++;
        return NULL;
    }
    return &history->slot[history->taken++ % HISTORY];
}

/* performance monitor */

void mon_pmon_restart(void *handle)
{
    ldbm_pmon_restart(&((mon_model *)handle)->pmon);
}

void mon_pmon_commit_now(void *handle)
{
    mon_model *mon = (mon_model *)handle;

    ldbm_pmon_commit_now(&mon->pmon, chain_of(mon)->shadow.format);
}

/* the next CPR word of the model, or the design word when asked for, 1 when it ends a window */
int mon_pmon_word(void *handle, int log2_symbols, int use_design, const svBitVecVal *x, const svBitVecVal *y,
                  int token)
{
    mon_model *mon = (mon_model *)handle;
    ldbm_cplx dx[LDBM_MAX_SYMS];
    ldbm_cplx dy[LDBM_MAX_SYMS];

    if (use_design) {
        ldbm_unpack_bus((const uint32_t *)x, mon->lanes / 2, 12, dx);
        ldbm_unpack_bus((const uint32_t *)y, mon->lanes / 2, 12, dy);
        return ldbm_pmon_word(&mon->pmon, log2_symbols, dx, dy, token, chain_of(mon)->shadow.format);
    } else {
        tap_history *history = &mon->tap[LDBM_CAP_CPR];
        tap_word *word;

        if (mon->pmon_taken >= history->pushed) {
            snprintf(mon->message, sizeof(mon->message), "monitor: CPR word %ld with no model word",
                     mon->pmon_taken);
            mon->pmon_taken++;
            return 0;
        }
        word = &history->slot[mon->pmon_taken++ % HISTORY];
        return ldbm_pmon_word(&mon->pmon, log2_symbols, word->x, word->y, word->token, word->format);
    }
}

int mon_pmon_result(void *handle, int which)
{
    mon_model *mon = (mon_model *)handle;

    switch (which) {
    case 0:
        return (int)mon->pmon.sig[0];
    case 1:
        return (int)mon->pmon.err[0];
    case 2:
        return (int)mon->pmon.sig[1];
    case 3:
        return (int)mon->pmon.err[1];
    default:
        return (int)mon->pmon.windows;
    }
}

int mon_pmon_snr_low(int sig_x, int err_x, int sig_y, int err_y, int ratio)
{
    uint32_t sig[2];
    uint32_t err[2];

    sig[0] = (uint32_t)sig_x;
    err[0] = (uint32_t)err_x;
    sig[1] = (uint32_t)sig_y;
    err[1] = (uint32_t)err_y;
    return ldbm_pmon_snr_low(sig, err, ratio);
}

/* capture buffer, one call per clock with the valid bits of every tap (bit t for tap t) and the fields
   of a CAP_CTRL write whose access phase is in this clock */
int mon_cap_clock(void *handle, int clock, int write, int start, int tap, int pol, int trig, int events, int valid)
{
    mon_model *mon = (mon_model *)handle;
    ldbm_capture *cap = &mon->cap;
    ldbm_capture_in in;
    cap_view *view = &mon->view[(clock + 1) % LOG_CLOCKS];
    long index[LDBM_CAP_TAPS];
    tap_word *word[LDBM_CAP_TAPS];
    int row;
    int t;
    int l;

    for (t = 0; t < LDBM_CAP_TAPS; t++) {
        word[t] = NULL;
        index[t] = -1;
        if (t <= LDBM_CAP_ADC && ((valid >> t) & 1))
            word[t] = take_word(mon, t, &index[t]);
    }

    memset(&in, 0, sizeof(in));
    in.clock = clock;
    in.write = write;
    in.start = start;
    in.tap = tap;
    in.pol = pol;
    in.trig = trig;
    in.los = events & 1;
    in.lock_lost = (events >> 1) & 1;
    in.cma_restart = (events >> 2) & 1;
    in.slip = (events >> 3) & 1;
    /* reserved taps take the ADC valid */
    in.valid = (valid >> (cap->tap > LDBM_CAP_ADC ? LDBM_CAP_ADC : cap->tap)) & 1;
    row = ldbm_capture_clock(cap, &in);
    if (row >= 0) {
        tap_word *source = cap->tap > LDBM_CAP_ADC ? NULL : word[cap->tap];

        mon->cap_index[row] = cap->tap > LDBM_CAP_ADC ? -1 : index[cap->tap];
        if (cap->tap <= LDBM_CAP_ADC && !source)
            snprintf(mon->message, sizeof(mon->message), "capture row %d: tap %d word %ld has no model word", row,
                     cap->tap, index[cap->tap]);
        for (l = 0; l < mon->lanes; l++)
            cap->row[row][l] = source ? ldbm_capture_entry(cap->tap, mon->lanes, cap->pol, source->x, source->y,
                                                           source->llr, source->format, l)
                                      : 0;
    }
    view->clock = clock + 1;
    view->busy = cap->busy;
    view->done = cap->done;
    view->ev_done = 0;
    if (cap->done && mon->done_clock < 0)
        mon->done_clock = clock + 1;
    if (!cap->done)
        mon->done_clock = -1;
    return row;
}

/* PSLVERR of the CAP_CTRL write given to the last mon_cap_clock */
int mon_cap_refused(void *handle)
{
    return ((mon_model *)handle)->cap.refused;
}

/* stored TAP, POL and TRIG in CAP_CTRL bit order, from the clock after the last mon_cap_clock */
int mon_cap_ctrl(void *handle)
{
    ldbm_capture *cap = &((mon_model *)handle)->cap;

    return (cap->ctrl_tap << 1) | (cap->ctrl_pol << 5) | (cap->ctrl_trig << 8);
}

/* busy and done that the design must show in a clock, known from the clock before */
int mon_cap_view(void *handle, int clock)
{
    mon_model *mon = (mon_model *)handle;
    cap_view *view = &mon->view[clock % LOG_CLOCKS];

    if (view->clock != clock)
        return -1;
    return view->busy | (view->done << 1);
}

/* the completion pulse of the clock given to the last mon_cap_clock, which sets IRQ_STATUS.CAP_DONE at its end */
int mon_cap_event(void *handle)
{
    return ((mon_model *)handle)->cap.ev_done;
}

/* the first clock of the held capture, -1 while none is held */
int mon_cap_done_clock(void *handle)
{
    return (int)((mon_model *)handle)->done_clock;
}

int mon_cap_read(void *handle, int word, int lane, int *error)
{
    mon_model *mon = (mon_model *)handle;

    return (int)ldbm_capture_read(&mon->cap, word, lane, error);
}

/* the tap word index of a captured row, -1 for a reserved tap */
int mon_cap_index(void *handle, int row)
{
    return (int)((mon_model *)handle)->cap_index[row & (LDBM_CAP_WORDS - 1)];
}

int mon_cap_levels(int lanes)
{
    return ldbm_capture_levels(lanes);
}

/* readbacks of the chain: 0 CD_ACTIVE, 1 CD_SECSUM, 2 FOE_FREQ, 3 FOE_EST */
int mon_readback(void *handle, int which)
{
    ldbm_chain *chain = chain_of((mon_model *)handle);

    switch (which) {
    case 0:
        return chain->cd_active_disp & 0xffff;
    case 1:
        return chain->cd_secsum & 0xffff;
    case 2:
        return (int)(chain->foe.freq & 0xffffff);
    default:
        return (int)((uint32_t)chain->foe.estimate & 0xffffff);
    }
}

#ifdef __cplusplus
}
#endif
