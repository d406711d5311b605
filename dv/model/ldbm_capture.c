#include <string.h>

#include "ldbm.h"

static const int llr_bits[3] = {2, 4, 6};

static uint32_t entry_of(ldbm_cplx sample)
{
    return ((uint32_t)sample.re & 0xfff) | (((uint32_t)sample.im & 0xfff) << 12);
}

int ldbm_capture_levels(int lanes)
{
    int levels = 0;
    int reach = 1;

    while (reach < lanes) {
        reach *= 4;
        levels++;
    }
    return levels;
}

/* clocks from a word on the boundary of a tap to its write into the RAM */
int ldbm_capture_delay(int tap)
{
    if (tap >= LDBM_CAP_SEC0 && tap < LDBM_CAP_SEC0 + LDBM_SECTIONS)
        return 11 - (tap - LDBM_CAP_SEC0);
    switch (tap) {
    case LDBM_CAP_ING:
        return 13;
    case LDBM_CAP_CDB:
        return 12;
    case LDBM_CAP_MIMO:
        return 5;
    case LDBM_CAP_FOE:
        return 4;
    case LDBM_CAP_CPR:
        return 3;
    case LDBM_CAP_LLR:
        return 4;
    default:
        return 14;
    }
}

/* entry of one lane of a word at a tap, from the signed boundary values */
uint32_t ldbm_capture_entry(int tap, int lanes, int pol, const ldbm_cplx *x, const ldbm_cplx *y, const int8_t *llr,
                            int format, int lane)
{
    const ldbm_cplx *word = pol ? y : x;
    int bits;
    uint32_t entry = 0;
    int j;

    if (lane < 0 || lane >= lanes)
        return 0;
    switch (tap) {
    case LDBM_CAP_ADC:
    case LDBM_CAP_ING:
    case LDBM_CAP_CDB:
    case LDBM_CAP_SEC0:
    case LDBM_CAP_SEC0 + 1:
    case LDBM_CAP_SEC0 + 2:
    case LDBM_CAP_SEC0 + 3:
    case LDBM_CAP_SEC0 + 4:
    case LDBM_CAP_SEC0 + 5:
        return entry_of(word[lane]);
    case LDBM_CAP_MIMO:
    case LDBM_CAP_FOE:
    case LDBM_CAP_CPR:
        return lane < lanes / 2 ? entry_of(word[lane]) : 0;
    case LDBM_CAP_LLR:
        bits = format >= 0 && format < 3 ? llr_bits[format] : llr_bits[0];
        if (4 * lane >= bits * lanes / 2)
            return 0;
        for (j = 0; j < 4; j++)
            entry |= ((uint32_t)llr[pol * bits * lanes / 2 + 4 * lane + j] & 0x1f) << (5 * j);
        return entry;
    default:
        return 0;
    }
}

void ldbm_capture_init(ldbm_capture *cap, int lanes)
{
    memset(cap, 0, sizeof(*cap));
    cap->lanes = lanes;
    cap->state = LDBM_CAP_IDLE;
    cap->settle_pending = 1;
}

/* Reset keeps the rows, which read as zero until a capture completes. It counts as a tap change
   in the first clock after it, so the chain settles from there. */
void ldbm_capture_reset(ldbm_capture *cap)
{
    cap->state = LDBM_CAP_IDLE;
    cap->busy = 0;
    cap->done = 0;
    cap->tap = cap->pol = cap->trig = 0;
    cap->ctrl_tap = cap->ctrl_pol = cap->ctrl_trig = 0;
    cap->words = 0;
    cap->los_last = 0;
    cap->ev_done = 0;
    cap->refused = 0;
    cap->settle_pending = 1;
}

/* Inputs of clock t, with busy and done seen from t+1, and the row written or -1. A CAP_CTRL write
   (write or start set) that changes TAP or POL while busy is refused, and refused is set for t. */
int ldbm_capture_clock(ldbm_capture *cap, const ldbm_capture_in *in)
{
    int events = 0;
    int row = -1;
    int start = 0;
    long ready;

    if (cap->settle_pending) {
        cap->settle_clock = in->clock + LDBM_CAP_SETTLE;
        cap->settle_pending = 0;
    }

    if (in->los && !cap->los_last)
        events |= 1;
    cap->los_last = in->los;
    if (in->lock_lost)
        events |= 2;
    if (in->cma_restart)
        events |= 4;
    if (in->slip)
        events |= 8;
    cap->ev_done = 0;
    cap->refused = 0;

    /* ctrl write */
    if (in->write || in->start) {
        int change = in->tap != cap->ctrl_tap || in->pol != cap->ctrl_pol;

        if (change && cap->busy) {
            cap->refused = 1;
        } else {
            if (change)
                cap->settle_clock = in->clock + LDBM_CAP_SETTLE;
            cap->ctrl_tap = in->tap;
            cap->ctrl_pol = in->pol;
            cap->ctrl_trig = in->trig;
            start = in->start;
        }
    }

    /* start, held until the chain has settled */
    if (start) {
        ready = in->clock > cap->settle_clock ? in->clock : cap->settle_clock;
        cap->tap = in->tap;
        cap->pol = in->pol;
        cap->trig = in->trig;
        cap->words = 0;
        cap->busy = 1;
        cap->done = 0;
        cap->arm_clock = ready + 1;
        cap->first_clock = ready + 2;
        cap->state = in->trig ? LDBM_CAP_ARMED : LDBM_CAP_WAIT;
        return -1;
    }

    switch (cap->state) {
    case LDBM_CAP_ARMED:
        if (in->clock >= cap->arm_clock && (events & cap->trig)) {
            cap->first_clock = in->clock + 2;
            cap->state = LDBM_CAP_WAIT;
        }
        break;
    case LDBM_CAP_WAIT:
        if (in->clock >= cap->first_clock && in->valid) {
            row = cap->words++;
            if (cap->words == LDBM_CAP_WORDS) {
                cap->last_clock = in->clock;
                cap->state = LDBM_CAP_FINISH;
            }
        }
        break;
    case LDBM_CAP_FINISH:
        if (in->clock == cap->last_clock + ldbm_capture_delay(cap->tap)) {
            cap->state = LDBM_CAP_IDLE;
            cap->busy = 0;
            cap->done = 1;
            cap->ev_done = 1;
        }
        break;
    default:
        break;
    }
    return row;
}

/* CAP_DATA of a read: PSLVERR while busy, zero while no capture is held */
uint32_t ldbm_capture_read(const ldbm_capture *cap, int word, int lane, int *error)
{
    *error = cap->busy;
    if (cap->busy || !cap->done || lane < 0 || lane >= cap->lanes)
        return 0;
    return cap->row[word & (LDBM_CAP_WORDS - 1)][lane];
}
