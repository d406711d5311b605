#include <stdlib.h>
#include <string.h>

#include "ldbm.h"

static const int grid_log2[3] = {9, 8, 7};
static const int bits_per_axis[3] = {1, 2, 3};

/* max-log metric of one label bit, before scaling */
static int32_t metric(int32_t x, int format, int bit)
{
    int32_t g = 1 << grid_log2[format];
    int32_t t = x < 0 ? -x : x;
    int32_t sign = x < 0 ? -1 : 1;

    if (format == 0)
        return x;
    if (format == 1) {
        if (bit == 0)
            return sign * (t <= 2 * g ? t : 2 * t - 2 * g);
        return t - 2 * g;
    }
    if (bit == 0) {
        if (t <= 2 * g)
            return sign * t;
        if (t <= 4 * g)
            return sign * (2 * t - 2 * g);
        if (t <= 6 * g)
            return sign * (3 * t - 6 * g);
        return sign * (4 * t - 12 * g);
    }
    if (bit == 1) {
        if (t <= 2 * g)
            return 2 * t - 6 * g;
        if (t <= 6 * g)
            return t - 4 * g;
        return 2 * t - 10 * g;
    }
    return t <= 4 * g ? 2 * g - t : t - 6 * g;
}

int32_t ldbm_llr(int32_t value, int format, int bit, int scale)
{
    return ldbm_round((int64_t)metric(value, format, bit) * scale, 6 + grid_log2[format], 5);
}

void ldbm_demap_init(ldbm_demap *demap, int lanes)
{
    demap->lanes = lanes;
    demap->format = 0;
    demap->scale = 256;
}

void ldbm_demap_commit_now(ldbm_demap *demap, const ldbm_demap_cfg *cfg)
{
    demap->format = cfg->format;
    demap->scale = cfg->scale;
}

void ldbm_demap_step(ldbm_demap *demap, const ldbm_demap_cfg *cfg, const ldbm_cplx *x, const ldbm_cplx *y,
                     int token, int8_t *llr, int *format)
{
    int syms = demap->lanes / 2;
    int per_axis;
    int symbol;
    int bit;

    if (token)
        ldbm_demap_commit_now(demap, cfg);
    per_axis = bits_per_axis[demap->format];
    memset(llr, 0, LDBM_MAX_LLRS);
    for (symbol = 0; symbol < 2 * syms; symbol++) {
        const ldbm_cplx *z = symbol < syms ? &x[symbol] : &y[symbol - syms];
        int base = 2 * per_axis * symbol;

        for (bit = 0; bit < per_axis; bit++) {
            llr[base + bit] = (int8_t)ldbm_llr(z->re, demap->format, bit, demap->scale);
            llr[base + per_axis + bit] = (int8_t)ldbm_llr(z->im, demap->format, bit, demap->scale);
        }
    }
    *format = demap->format;
}

void ldbm_pack_init(ldbm_pack *pack, int lanes)
{
    memset(pack, 0, sizeof(*pack));
    pack->lanes = lanes;
}

/* returns 1 when a partial beat is dropped */
int ldbm_pack_enable(ldbm_pack *pack, int enable)
{
    int dropped = 0;

    if (enable && !pack->enabled) {
        pack->chunks = 0;
        pack->first = 1;
    } else if (!enable && pack->enabled) {
        dropped = pack->chunks != 0;
        pack->partial_drops += dropped;
        pack->chunks = 0;
    }
    pack->enabled = enable;
    return dropped;
}

/* returns 1 when the word completes a beat */
int ldbm_pack_step(ldbm_pack *pack, const int8_t *llr, int format, int8_t *beat, int *user)
{
    int chunk_llrs = 2 * pack->lanes;
    int chunks = bits_per_axis[format];
    int complete = 0;
    int chunk;

    if (!pack->enabled)
        return 0;
    for (chunk = 0; chunk < chunks; chunk++) {
        memcpy(pack->beat + chunk_llrs * pack->chunks, llr + chunk_llrs * chunk, chunk_llrs);
        if (++pack->chunks == 3) {
            memcpy(beat, pack->beat, 3 * chunk_llrs);
            *user = format | (pack->first << 2);
            pack->first = 0;
            pack->chunks = 0;
            complete = 1;
        }
    }
    return complete;
}

void ldbm_skid_init(ldbm_skid *skid)
{
    memset(skid, 0, sizeof(*skid));
}

/* end of a clock: the head leaves on TREADY, the beat completed in the previous clock is written or dropped,
   and the beat completed in this clock waits for its write; returns 1 when a beat is dropped */
int ldbm_skid_clock(ldbm_skid *skid, int ready, const int8_t *beat, int user, int complete)
{
    int leaves = skid->count != 0 && ready;
    int drop = 0;

    if (leaves) {
        memmove(skid->beat[0], skid->beat[1], sizeof(skid->beat[0]) * (LDBM_SKID_BEATS - 1));
        memmove(&skid->user[0], &skid->user[1], sizeof(skid->user[0]) * (LDBM_SKID_BEATS - 1));
        skid->count--;
        skid->sent++;
    }

    /* full means four beats at the start of the clock with none leaving */
    if (skid->write) {
        if (skid->count == LDBM_SKID_BEATS) {
            drop = 1;
            skid->dropped[skid->write_user & 3]++;
        } else {
            memcpy(skid->beat[skid->count], skid->write_beat, sizeof(skid->write_beat));
            skid->user[skid->count] = skid->write_user;
            skid->count++;
        }
    }
    skid->overflow = drop;

    skid->write = complete;
    if (complete) {
        memcpy(skid->write_beat, beat, sizeof(skid->write_beat));
        skid->write_user = user;
    }
    return drop;
}

/* packer and output fifo in clock time, driven by the timing of the packer input. Each beat carries its
   number in place of TUSER, and the bench takes the contents from the chain model */
typedef struct {
    ldbm_pack pack;
    ldbm_skid skid;
    long completed;
} ldbm_flow;

void *ldbm_flow_new(int lanes)
{
    ldbm_flow *flow = (ldbm_flow *)malloc(sizeof(ldbm_flow));

    ldbm_pack_init(&flow->pack, lanes);
    ldbm_skid_init(&flow->skid);
    flow->completed = 0;
    return flow;
}

void ldbm_flow_reset(void *handle)
{
    ldbm_flow *flow = (ldbm_flow *)handle;

    ldbm_pack_init(&flow->pack, flow->pack.lanes);
    ldbm_skid_init(&flow->skid);
    flow->completed = 0;
}

/* TVALID of the current clock, the number of the head beat and inc_overflow */
int ldbm_flow_head(void *handle, int *number, int *overflow)
{
    ldbm_skid *skid = &((ldbm_flow *)handle)->skid;

    *overflow = skid->overflow;
    *number = skid->count ? skid->user[0] : -1;
    return skid->count != 0;
}

void ldbm_flow_clock(void *handle, int enable, int valid, int format, int ready)
{
    ldbm_flow *flow = (ldbm_flow *)handle;
    static int8_t llr[LDBM_MAX_LLRS];
    static int8_t beat[LDBM_MAX_LLRS];
    int user;
    int complete = 0;

    ldbm_pack_enable(&flow->pack, enable);
    if (valid)
        complete = ldbm_pack_step(&flow->pack, llr, format > 2 ? 2 : format, beat, &user);
    ldbm_skid_clock(&flow->skid, ready, beat, (int)flow->completed, complete);
    flow->completed += complete;
}

/* beats dropped since reset */
int ldbm_flow_dropped(void *handle)
{
    const long *dropped = ((ldbm_flow *)handle)->skid.dropped;

    return (int)(dropped[0] + dropped[1] + dropped[2] + dropped[3]);
}
