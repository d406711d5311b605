#include <string.h>

#include "ldbm.h"

void ldbm_shadow_reset(ldbm_shadow *shadow, int lanes)
{
    memset(shadow, 0, sizeof(*shadow));
    ldbm_ing_shadow_reset(&shadow->ing);
    shadow->cd.edge = 2 * lanes;
    ldbm_dbp_cfg_reset(&shadow->dbp);
    shadow->mimo_taps = 15;
    shadow->cpr_m1 = 7;
    shadow->llr_scale = 256;
}

void ldbm_direct_reset(ldbm_direct *direct)
{
    memset(direct, 0, sizeof(*direct));
    ldbm_ing_cfg_reset(&direct->ing);
    direct->mimo.taps = 15;
    direct->mimo.mu_shift = 10;
    direct->mimo.init_spike = 1;
    direct->mimo.cma_r2 = 524288;
    direct->mimo.sing_thresh = 4096;
    direct->mimo.centre_thresh = 16;
    direct->mimo.centre_en = 1;
    direct->foe.log2_avg = 4;
    direct->foe.gain_shift = 4;
    direct->foe.acq = 1;
    direct->foe.track_gain = 32;
    direct->cpr_slip = 0x1c00;
}

void ldbm_chain_init(ldbm_chain *chain, int lanes)
{
    memset(chain, 0, sizeof(*chain));
    chain->lanes = lanes;
    ldbm_ingress_init(&chain->ing, lanes);
    ldbm_cd_init(&chain->cd, lanes);
    ldbm_dbp_init(&chain->dbp, lanes);
    ldbm_mimo_init(&chain->mimo, lanes);
    ldbm_foe_init(&chain->foe, lanes, chain->mimo.upd);
    ldbm_cpr_init(&chain->cpr, lanes, chain->mimo.upd, 0, 11);
    ldbm_demap_init(&chain->demap, lanes);
    ldbm_pack_init(&chain->pack, lanes);
    ldbm_shadow_reset(&chain->shadow, lanes);
    ldbm_direct_reset(&chain->direct);
}

/* sum of SEC_DISP over the shadow sections that are not bypassed, saturated to 16 bits */
int ldbm_chain_section_sum(const ldbm_chain *chain)
{
    int64_t sum = 0;
    int s;

    for (s = 0; s < LDBM_SECTIONS; s++)
        if (!chain->shadow.dbp.sec[s].bypass)
            sum += chain->shadow.sec_disp[s];
    return ldbm_sat(sum, 16);
}

/* bulk range B of the cd page, floor(7500 L / 256) ps/nm */
int ldbm_chain_bulk_max(const ldbm_chain *chain)
{
    return 7500 * chain->lanes / 256;
}

static int bulk_clamp(const ldbm_chain *chain, int64_t value, int *saturated)
{
    int limit = ldbm_chain_bulk_max(chain);

    *saturated = value > limit || value < -limit;
    if (value > limit)
        return limit;
    if (value < -limit)
        return -limit;
    return (int)value;
}

/* bulk dispersion a commit brings into use, formed at full width and saturated to the bulk range */
int ldbm_chain_bulk_target(const ldbm_chain *chain, int *saturated)
{
    int64_t sum = 0;
    int s;

    if (!chain->auto_mode)
        return bulk_clamp(chain, chain->shadow.cd_disp, saturated);
    for (s = 0; s < LDBM_SECTIONS; s++)
        if (!chain->shadow.dbp.sec[s].bypass)
            sum += chain->shadow.sec_disp[s];
    return bulk_clamp(chain, (int64_t)chain->scan_est - sum, saturated);
}

/* a saturated bulk sets the sticky flag also when the bank is kept */
static void load_bank(ldbm_chain *chain)
{
    int saturated;
    int target = ldbm_chain_bulk_target(chain, &saturated);

    if (target != chain->cd_active_disp) {
        ldbm_cd_gen_start(&chain->cd);
        ldbm_cd_gen_done(&chain->cd, target);
        chain->cd_active_disp = target;
    }
    chain->cd_secsum = ldbm_chain_section_sum(chain);
    chain->bulk_sat |= saturated;
}

/* the generator runs before the token is placed, so its bank is ready for the token */
void ldbm_chain_commit(ldbm_chain *chain)
{
    load_bank(chain);
    chain->commit_pending = 1;
}

/* sequencer bank update after a scan, from the active section sum; 0 when the bank is kept */
int ldbm_chain_bank_update(ldbm_chain *chain)
{
    int saturated;
    int target = bulk_clamp(chain, (int64_t)chain->scan_est - chain->cd_secsum, &saturated);

    chain->bulk_sat |= saturated;
    if (target == chain->cd_active_disp)
        return 0;
    ldbm_cd_gen_start(&chain->cd);
    ldbm_cd_gen_done(&chain->cd, target);
    ldbm_cd_swap(&chain->cd);
    chain->cd_active_disp = target;
    return 1;
}

static void cpr_settings(const ldbm_chain *chain, ldbm_cpr_cfg *cfg)
{
    cfg->cpr_en = chain->direct.cpr_en;
    cfg->format = chain->shadow.format;
    cfg->m1 = chain->shadow.cpr_m1;
    cfg->slip_thresh = chain->direct.cpr_slip;
}

static void demap_settings(const ldbm_chain *chain, ldbm_demap_cfg *cfg)
{
    cfg->format = chain->shadow.format;
    cfg->scale = chain->shadow.llr_scale;
}

void ldbm_chain_commit_now(ldbm_chain *chain)
{
    ldbm_mimo_cfg mimo = chain->direct.mimo;
    ldbm_cpr_cfg cpr;
    ldbm_demap_cfg demap;

    load_bank(chain);
    ldbm_ingress_commit_now(&chain->ing, &chain->shadow.ing);
    ldbm_cd_commit_now(&chain->cd, &chain->shadow.cd);
    ldbm_dbp_commit_now(&chain->dbp, &chain->shadow.dbp);
    mimo.taps = chain->shadow.mimo_taps;
    mimo.format = chain->shadow.format;
    ldbm_mimo_commit_now(&chain->mimo, &mimo);
    cpr_settings(chain, &cpr);
    ldbm_cpr_commit_now(&chain->cpr, &cpr);
    demap_settings(chain, &demap);
    ldbm_demap_commit_now(&chain->demap, &demap);
    chain->commit_pending = 0;
}

int ldbm_chain_step(ldbm_chain *chain, const int32_t raw[LDBM_ADC_LANES][LDBM_MAX_LANES])
{
    static ldbm_cplx rot[LDBM_MAX_UPD];
    static ldbm_cplx err_x[LDBM_MAX_UPD];
    static ldbm_cplx err_y[LDBM_MAX_UPD];
    static int8_t llr[LDBM_MAX_LLRS];
    ldbm_mimo_cfg mimo = chain->direct.mimo;
    ldbm_cpr_cfg cpr;
    ldbm_demap_cfg demap;
    int token = 0;
    int i;

    chain->token_left = 0;
    chain->partial_dropped = chain->hook ? 0 : ldbm_pack_enable(&chain->pack, chain->direct.llr_en);
    chain->ing_out.count = chain->cd_out.count = chain->dbp_out.count = 0;
    chain->mimo_out.count = chain->foe_out.count = chain->cpr_out.count = 0;
    for (i = 0; i < LDBM_SECTIONS; i++)
        chain->sec_out[i].count = 0;
    chain->beats = 0;
    mimo.taps = chain->shadow.mimo_taps;
    mimo.format = chain->shadow.format;
    cpr_settings(chain, &cpr);
    demap_settings(chain, &demap);

    /* token on the next even word after a commit */
    if (chain->commit_pending && chain->words % 2 == 0) {
        token = 1;
        chain->commit_pending = 0;
    }
    chain->words++;

    chain->ing_out.count = ldbm_ingress_step(&chain->ing, &chain->direct.ing, &chain->shadow.ing, raw, token,
                                             &chain->ing_out.word[0], &chain->ing_status);
    if (chain->ing_out.count && chain->hook)
        chain->hook(chain->hook_context, LDBM_AT_CD);
    if (chain->ing_out.count)
        chain->cd_out.count =
            ldbm_cd_step(&chain->cd, &chain->shadow.cd, &chain->ing_out.word[0], chain->cd_out.word, NULL, NULL);

    for (i = 0; i < chain->cd_out.count; i++) {
        ldbm_word *sections = &chain->dbp_out.word[chain->dbp_out.count];
        ldbm_word *symbols = &chain->mimo_out.word[chain->mimo_out.count];
        ldbm_word *derotated;
        ldbm_word *recovered;
        int format;

        int ok = ldbm_dbp_step(&chain->dbp, &chain->shadow.dbp, &chain->cd_out.word[i], sections);
        int s;

        for (s = 0; s < chain->dbp.sections_out; s++)
            chain->sec_out[s].word[chain->sec_out[s].count++] = chain->dbp.section_out[s];
        if (!ok)
            continue;
        chain->dbp_out.count++;

        if (chain->hook) {
            chain->hook(chain->hook_context, LDBM_AT_MIMO);
            mimo.mode = chain->direct.mimo.mode;
        }
        if (!ldbm_mimo_step(&chain->mimo, &mimo, sections, symbols->x, symbols->y, &symbols->token))
            continue;
        ldbm_mimo_leave(&chain->mimo, chain->mimo.outputs - 1, mimo.format);
        symbols->valid = 1;
        chain->mimo_out.count++;

        if (chain->hook)
            chain->hook(chain->hook_context, LDBM_AT_FOE);
        derotated = &chain->foe_out.word[chain->foe_out.count++];
        ldbm_foe_step(&chain->foe, &chain->direct.foe, symbols->x, symbols->y, derotated->x, derotated->y, rot);
        derotated->valid = 1;
        derotated->token = symbols->token;

        if (chain->hook) {
            chain->hook(chain->hook_context, LDBM_AT_CPR);
            cpr.cpr_en = chain->direct.cpr_en;
        }
        recovered = &chain->cpr_out.word[chain->cpr_out.count];
        if (!ldbm_cpr_step(&chain->cpr, &cpr, derotated->x, derotated->y, rot, derotated->token, recovered->x,
                           recovered->y, &recovered->token, err_x, err_y))
            continue;
        recovered->valid = 1;
        chain->cpr_out.count++;
        ldbm_foe_increment(&chain->foe, chain->cpr.ft_inc, chain->direct.foe.track_gain);
        ldbm_mimo_dd_error(&chain->mimo, err_x, err_y);

        ldbm_demap_step(&chain->demap, &demap, recovered->x, recovered->y, recovered->token, llr, &format);
        memcpy(chain->llr_word[chain->cpr_out.count - 1], llr, sizeof(chain->llr_word[0]));
        chain->llr_format[chain->cpr_out.count - 1] = format;
        if (chain->hook) {
            chain->hook(chain->hook_context, LDBM_AT_PACK);
            chain->partial_dropped |= ldbm_pack_enable(&chain->pack, chain->direct.llr_en);
        }
        if (ldbm_pack_step(&chain->pack, llr, format, chain->beat[chain->beats], &chain->beat_user[chain->beats]))
            chain->beats++;
        chain->token_left |= recovered->token;
    }
    return chain->beats;
}
