#include <string.h>

#include "ldbm.h"

#define DISP_CONSTANT 1015068

static int log2_of(int n)
{
    int bits = 0;

    while ((1 << bits) < n)
        bits++;
    return bits;
}

int ldbm_scan_range(int lanes)
{
    return 8400 * lanes / 256;
}

int ldbm_scan_blocks_log2(int lanes, int log2_blocks)
{
    int floor_blocks = log2_of(lanes) - 2 < 3 ? 3 : log2_of(lanes) - 2;

    return log2_blocks < floor_blocks ? floor_blocks : log2_blocks;
}

static int phase_count(int first, int last, int step)
{
    return last < first ? 0 : (last - first) / step + 1;
}

static void setup_coarse(ldbm_scan *scan)
{
    int range = ldbm_scan_range(scan->lanes);

    scan->phase = LDBM_SCAN_COARSE;
    scan->first = -range;
    scan->step = scan->coarse;
    scan->count = phase_count(-range, range, scan->coarse);
    scan->pass = 0;
    scan->best_valid = 0;
}

static void setup_fine(ldbm_scan *scan)
{
    int range = ldbm_scan_range(scan->lanes);
    int low = scan->best_disp - 3 * scan->fine;
    int high;

    if (low < -range)
        low = -range;
    high = low + 7 * scan->fine;
    if (high > range)
        high = range;
    scan->phase = LDBM_SCAN_FINE;
    scan->first = low;
    scan->step = scan->fine;
    scan->count = phase_count(low, high, scan->fine);
    scan->pass = 0;
    scan->best_valid = 0;
}

/* blocks of one pass, as a power of two */
static int pass_log2(const ldbm_scan *scan)
{
    if (scan->phase == LDBM_SCAN_FINE)
        return scan->log2_blocks + 4 > LDBM_SCAN_LOG2_MAX ? LDBM_SCAN_LOG2_MAX : scan->log2_blocks + 4;
    return scan->log2_blocks;
}

static int passes(const ldbm_scan *scan)
{
    return (scan->count + LDBM_SCAN_SLOTS - 1) / LDBM_SCAN_SLOTS;
}

void ldbm_scan_init(ldbm_scan *scan, int lanes)
{
    memset(scan, 0, sizeof(*scan));
    scan->lanes = lanes;
    scan->phase = LDBM_SCAN_IDLE;
}

void ldbm_scan_start(ldbm_scan *scan, int log2_blocks, int coarse, int fine)
{
    scan->log2_blocks = ldbm_scan_blocks_log2(scan->lanes, log2_blocks);
    scan->coarse = coarse ? coarse : 1;
    scan->fine = fine ? fine : 1;
    scan->phase = LDBM_SCAN_WAIT_COARSE;
    scan->wait = scan->lanes / 8 + 4;
    scan->blocks = 0;
}

void ldbm_scan_abort(ldbm_scan *scan)
{
    scan->phase = LDBM_SCAN_IDLE;
}

int ldbm_scan_busy(const ldbm_scan *scan)
{
    return scan->phase != LDBM_SCAN_IDLE;
}

/* correlation of one candidate with the polarization sum of the tone products */
static void correlate(const ldbm_scan *scan, int disp, const ldbm_cplx *tone, int64_t *sum_re, int64_t *sum_im)
{
    int lanes = scan->lanes;
    int bits = 24 + log2_of(4 * lanes);
    uint64_t mask = ((uint64_t)1 << bits) - 1;
    uint64_t step = (uint64_t)(-(int64_t)DISP_CONSTANT * disp) & mask;
    uint64_t phase = (((uint64_t)1 << (bits - 11)) - (uint64_t)(lanes / 8) * step) & mask;
    int slot;

    *sum_re = 0;
    *sum_im = 0;
    for (slot = 0; slot < lanes / 4; slot++) {
        ldbm_cplx c;
        ldbm_cplx p = tone[slot];

        ldbm_sincos((int)(phase >> (bits - 10)), &c);
        *sum_re += ldbm_round((int64_t)p.re * c.re - (int64_t)p.im * c.im, 11, 16);
        *sum_im += ldbm_round((int64_t)p.re * c.im + (int64_t)p.im * c.re, 11, 16);
        phase = (phase + step) & mask;
    }
}

/* polarization sum of the tone products of one delta */
void ldbm_scan_tone_pair(int lanes, ldbm_cplx u_x, ldbm_cplx v_x, ldbm_cplx u_y, ldbm_cplx v_y, ldbm_cplx *tone)
{
    int shift = 12 - log2_of(4 * lanes);

    tone->re = ldbm_round((int64_t)u_x.re * v_x.re + (int64_t)u_x.im * v_x.im, shift, 16) +
               ldbm_round((int64_t)u_y.re * v_y.re + (int64_t)u_y.im * v_y.im, shift, 16);
    tone->im = ldbm_round((int64_t)u_x.im * v_x.re - (int64_t)u_x.re * v_x.im, shift, 16) +
               ldbm_round((int64_t)u_y.im * v_y.re - (int64_t)u_y.re * v_y.im, shift, 16);
}

/* tone products P(delta), delta = -L/8 + slot, from the bins in natural order */
void ldbm_scan_tone(int lanes, const ldbm_cplx *bins_x, const ldbm_cplx *bins_y, ldbm_cplx *tone)
{
    int n = 4 * lanes;
    int slot;

    for (slot = 0; slot < lanes / 4; slot++) {
        int delta = slot - lanes / 8;
        int low = (n - lanes + delta) % n;

        ldbm_scan_tone_pair(lanes, bins_x[low], bins_x[lanes + delta], bins_y[low], bins_y[lanes + delta],
                            &tone[slot]);
    }
}

/* table index of the ramp of candidate disp at delta = -L/8 + slot */
int ldbm_scan_ramp_index(int lanes, int disp, int slot)
{
    int bits = 24 + log2_of(4 * lanes);
    uint64_t mask = ((uint64_t)1 << bits) - 1;
    uint64_t step = (uint64_t)(-(int64_t)DISP_CONSTANT * disp) & mask;
    uint64_t phase = (((uint64_t)1 << (bits - 11)) - (uint64_t)(lanes / 8) * step + (uint64_t)slot * step) & mask;

    return (int)(phase >> (bits - 10));
}

/* quarter-step refinement of the fine winner by a parabola through its cost and its neighbours */
int ldbm_scan_refine(int winner, int fine, uint32_t below, uint32_t centre, uint32_t above)
{
    int64_t d = 2 * (int64_t)centre - below - above;
    int64_t e = 4 * ((int64_t)above - below);
    int q;

    if (e > 3 * d)
        q = 2;
    else if (e > d)
        q = 1;
    else if (e >= -d)
        q = 0;
    else if (e >= -3 * d)
        q = -1;
    else
        q = -2;
    return winner + (int)ldbm_asr((int64_t)q * (fine ? fine : 1) + 2, 2);
}

static void finish_pass(ldbm_scan *scan)
{
    int shift = pass_log2(scan);
    int slot;

    for (slot = 0; slot < LDBM_SCAN_SLOTS; slot++) {
        int index = LDBM_SCAN_SLOTS * scan->pass + slot;
        uint32_t cost;

        if (index >= scan->count)
            break;
        cost = (uint32_t)(scan->accumulator[slot] >> shift);
        scan->pass_cost[slot] = cost;
        if (!scan->best_valid || cost > scan->best_cost) {
            scan->best_valid = 1;
            scan->best_cost = cost;
            scan->best_index = index;
            scan->best_disp = scan->first + index * scan->step;
        }
    }
    scan->pass++;
}

static int fine_estimate(const ldbm_scan *scan)
{
    int index = scan->best_index;

    if (index == 0 || index + 1 >= scan->count)
        return scan->best_disp;
    return ldbm_scan_refine(scan->best_disp, scan->fine, scan->pass_cost[index - 1], scan->pass_cost[index],
                            scan->pass_cost[index + 1]);
}

/* one valid block; returns 1 when it was the last block of the scan */
int ldbm_scan_block(ldbm_scan *scan, const ldbm_cplx *tone)
{
    int log2_lanes = log2_of(scan->lanes);
    int slot;

    switch (scan->phase) {
    case LDBM_SCAN_WAIT_COARSE:
    case LDBM_SCAN_WAIT_FINE:
        if (--scan->wait > 0)
            return 0;
        if (scan->phase == LDBM_SCAN_WAIT_COARSE)
            setup_coarse(scan);
        else
            setup_fine(scan);
        scan->blocks = 0;
        memset(scan->accumulator, 0, sizeof(scan->accumulator));
        return 0;
    case LDBM_SCAN_COARSE:
    case LDBM_SCAN_FINE:
        break;
    default:
        return 0;
    }

    for (slot = 0; slot < LDBM_SCAN_SLOTS; slot++) {
        int index = LDBM_SCAN_SLOTS * scan->pass + slot;
        int64_t sum_re;
        int64_t sum_im;
        int64_t c_re;
        int64_t c_im;

        if (index >= scan->count)
            break;
        correlate(scan, scan->first + index * scan->step, tone, &sum_re, &sum_im);
        c_re = ldbm_round(sum_re, log2_lanes - 4, 16);
        c_im = ldbm_round(sum_im, log2_lanes - 4, 16);
        scan->accumulator[slot] += (uint64_t)(c_re * c_re + c_im * c_im);
    }

    if (++scan->blocks < (1 << pass_log2(scan)))
        return 0;
    finish_pass(scan);
    scan->blocks = 0;
    memset(scan->accumulator, 0, sizeof(scan->accumulator));
    if (scan->pass < passes(scan))
        return 0;

    if (scan->phase == LDBM_SCAN_COARSE) {
        scan->coarse_winner = scan->best_disp;
        scan->phase = LDBM_SCAN_WAIT_FINE;
        scan->wait = scan->lanes / 8 + 24;
        return 0;
    }
    scan->estimate = fine_estimate(scan);
    scan->cost = scan->best_cost;
    scan->phase = LDBM_SCAN_IDLE;
    return 1;
}

/* blocks a whole scan takes, whatever the coarse winner */
int ldbm_scan_length(int lanes, int log2_blocks, int coarse)
{
    int range = ldbm_scan_range(lanes);
    int log2_pass = ldbm_scan_blocks_log2(lanes, log2_blocks);
    int log2_fine = log2_pass + 4 > LDBM_SCAN_LOG2_MAX ? LDBM_SCAN_LOG2_MAX : log2_pass + 4;
    int coarse_count = phase_count(-range, range, coarse ? coarse : 1);

    return lanes / 8 + 4 + (1 << log2_pass) * ((coarse_count + 7) / 8) + lanes / 8 + 24 + (1 << log2_fine);
}
