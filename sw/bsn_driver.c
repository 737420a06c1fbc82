/* Basalt-NoC register driver (see bsn_driver.h). */
#include "bsn_driver.h"

#include <stddef.h>

#define BSN_FIELD(value, reg_field) \
    (((value) & reg_field##_MASK) >> reg_field##_SHIFT)
#define BSN_PUT(value, reg_field) \
    (((uint32_t)(value) << reg_field##_SHIFT) & reg_field##_MASK)

#define BSN_IRQ_QOS_MASK (BSN_IRQ_STATUS_QOS_SAT_MASK | BSN_IRQ_STATUS_QOS_URG_MASK)
#define BSN_QOS_STATUS_MASK (BSN_QOS_STATUS_SAT_MASK | BSN_QOS_STATUS_URG_MASK)
#define BSN_NUM_PORTS 5u
/* QCH_STATUS.STATE encodings (registers document). */
#define BSN_QCH_STATE_RUN 0u
#define BSN_QCH_STATE_QUIESCED 2u
#define BSN_QCH_STATE_DENIED 3u

static uint32_t rd(const struct bsn_dev *dev, uint32_t ofs)
{
    return dev->read32(dev->base + ofs);
}

static void wr(const struct bsn_dev *dev, uint32_t ofs, uint32_t value)
{
    dev->write32(dev->base + ofs, value);
}

int bsn_init(const struct bsn_dev *dev, unsigned lo_cap, int enable_irq)
{
    uint32_t id = rd(dev, BSN_REG_ID);

    if (BSN_FIELD(id, BSN_ID_MAGIC) != 0x42534eu) {
        return -1;
    }
    wr(dev, BSN_REG_TGT_LO_CAP, BSN_PUT(lo_cap, BSN_TGT_LO_CAP_CAP));
    bsn_err_log_clear(dev);
    wr(dev, BSN_REG_IRQ_STATUS, BSN_IRQ_STATUS_DECERR_MASK | BSN_IRQ_QOS_MASK);
    wr(dev, BSN_REG_IRQ_ENABLE,
       enable_irq ? (BSN_IRQ_ENABLE_DECERR_MASK | BSN_IRQ_ENABLE_QOS_SAT_MASK |
                     BSN_IRQ_ENABLE_QOS_URG_MASK) : 0u);
    return 0;
}

unsigned bsn_num_ini(const struct bsn_dev *dev)
{
    return BSN_FIELD(rd(dev, BSN_REG_CFG0), BSN_CFG0_NUM_INI);
}

/* Polls register ofs until the bits of mask read zero. */
static int poll_clear(const struct bsn_dev *dev, uint32_t ofs, uint32_t mask, unsigned max_polls)
{
    unsigned n;

    for (n = 0; n < max_polls; n++) {
        if ((rd(dev, ofs) & mask) == 0u) {
            return BSN_OK;
        }
    }
    return BSN_ERR_TIMEOUT;
}

int bsn_qos_program(const struct bsn_dev *dev, unsigned ini, const struct bsn_qos_cfg *cfg,
                    unsigned max_polls)
{
    uint32_t ctrl;

    if (ini >= bsn_num_ini(dev)) {
        return BSN_ERR_ARG;
    }
    /* A commit written earlier may still be pending, not yet handed to the regulator; it is
     * handed over with the shadow set as it is then. Wait until it has applied, so that the
     * earlier set takes effect on its own before the shadow registers change. */
    if (poll_clear(dev, BSN_REG_QOS_COMMIT(ini), BSN_QOS_COMMIT_PENDING_MASK, max_polls) !=
        BSN_OK) {
        return BSN_ERR_TIMEOUT;
    }
    ctrl = BSN_PUT(cfg->rd_en != 0, BSN_QOS_CTRL_RD_EN) |
           BSN_PUT(cfg->wr_en != 0, BSN_QOS_CTRL_WR_EN) |
           BSN_PUT(cfg->rd_ovr_en != 0, BSN_QOS_CTRL_RD_OVR_EN) |
           BSN_PUT(cfg->wr_ovr_en != 0, BSN_QOS_CTRL_WR_OVR_EN) |
           BSN_PUT(cfg->rd_ovr_qos, BSN_QOS_CTRL_RD_OVR_QOS) |
           BSN_PUT(cfg->wr_ovr_qos, BSN_QOS_CTRL_WR_OVR_QOS) |
           BSN_PUT(cfg->urg_qos, BSN_QOS_CTRL_URG_QOS);
    /* The whole set goes to the shadow registers first; the commit hands it over as one, and
     * the regulator applies it at its next quiet point, so no request sees a partial set. */
    wr(dev, BSN_REG_QOS_CTRL(ini), ctrl);
    wr(dev, BSN_REG_QOS_RD_RATE(ini), BSN_PUT(cfg->rd_rate, BSN_QOS_RD_RATE_RATE));
    wr(dev, BSN_REG_QOS_RD_DEPTH(ini), BSN_PUT(cfg->rd_depth, BSN_QOS_RD_DEPTH_DEPTH));
    wr(dev, BSN_REG_QOS_WR_RATE(ini), BSN_PUT(cfg->wr_rate, BSN_QOS_WR_RATE_RATE));
    wr(dev, BSN_REG_QOS_WR_DEPTH(ini), BSN_PUT(cfg->wr_depth, BSN_QOS_WR_DEPTH_DEPTH));
    wr(dev, BSN_REG_QOS_OUTST(ini), BSN_PUT(cfg->rd_max_outst, BSN_QOS_OUTST_RD_MAX) |
                                         BSN_PUT(cfg->wr_max_outst, BSN_QOS_OUTST_WR_MAX));
    wr(dev, BSN_REG_QOS_URG(ini), BSN_PUT(cfg->urg_bound, BSN_QOS_URG_BOUND));
    wr(dev, BSN_REG_QOS_COMMIT(ini), BSN_QOS_COMMIT_COMMIT_MASK);
    return poll_clear(dev, BSN_REG_QOS_COMMIT(ini), BSN_QOS_COMMIT_PENDING_MASK, max_polls);
}

int bsn_qos_shadow_read(const struct bsn_dev *dev, unsigned ini, struct bsn_qos_cfg *cfg)
{
    uint32_t ctrl;
    uint32_t outst;

    if (ini >= bsn_num_ini(dev)) {
        return BSN_ERR_ARG;
    }
    ctrl = rd(dev, BSN_REG_QOS_CTRL(ini));
    outst = rd(dev, BSN_REG_QOS_OUTST(ini));
    cfg->rd_en = (int)BSN_FIELD(ctrl, BSN_QOS_CTRL_RD_EN);
    cfg->wr_en = (int)BSN_FIELD(ctrl, BSN_QOS_CTRL_WR_EN);
    cfg->rd_ovr_en = (int)BSN_FIELD(ctrl, BSN_QOS_CTRL_RD_OVR_EN);
    cfg->wr_ovr_en = (int)BSN_FIELD(ctrl, BSN_QOS_CTRL_WR_OVR_EN);
    cfg->rd_ovr_qos = BSN_FIELD(ctrl, BSN_QOS_CTRL_RD_OVR_QOS);
    cfg->wr_ovr_qos = BSN_FIELD(ctrl, BSN_QOS_CTRL_WR_OVR_QOS);
    cfg->urg_qos = BSN_FIELD(ctrl, BSN_QOS_CTRL_URG_QOS);
    cfg->rd_rate = BSN_FIELD(rd(dev, BSN_REG_QOS_RD_RATE(ini)), BSN_QOS_RD_RATE_RATE);
    cfg->rd_depth = BSN_FIELD(rd(dev, BSN_REG_QOS_RD_DEPTH(ini)), BSN_QOS_RD_DEPTH_DEPTH);
    cfg->wr_rate = BSN_FIELD(rd(dev, BSN_REG_QOS_WR_RATE(ini)), BSN_QOS_WR_RATE_RATE);
    cfg->wr_depth = BSN_FIELD(rd(dev, BSN_REG_QOS_WR_DEPTH(ini)), BSN_QOS_WR_DEPTH_DEPTH);
    cfg->rd_max_outst = BSN_FIELD(outst, BSN_QOS_OUTST_RD_MAX);
    cfg->wr_max_outst = BSN_FIELD(outst, BSN_QOS_OUTST_WR_MAX);
    cfg->urg_bound = BSN_FIELD(rd(dev, BSN_REG_QOS_URG(ini)), BSN_QOS_URG_BOUND);
    return BSN_OK;
}

int bsn_qos_counters_read(const struct bsn_dev *dev, unsigned ini, struct bsn_qos_counters *cnt)
{
    if (ini >= bsn_num_ini(dev)) {
        return BSN_ERR_ARG;
    }
    /* Each register shows the latest snapshot; the four may come from different snapshots. */
    cnt->rd_bytes = rd(dev, BSN_REG_QOS_RD_BYTES(ini));
    cnt->wr_bytes = rd(dev, BSN_REG_QOS_WR_BYTES(ini));
    cnt->rd_stall = rd(dev, BSN_REG_QOS_RD_STALL(ini));
    cnt->wr_stall = rd(dev, BSN_REG_QOS_WR_STALL(ini));
    return BSN_OK;
}

int bsn_qos_counters_clear(const struct bsn_dev *dev, unsigned ini, unsigned max_polls)
{
    if (ini >= bsn_num_ini(dev)) {
        return BSN_ERR_ARG;
    }
    wr(dev, BSN_REG_QOS_COMMIT(ini), BSN_QOS_COMMIT_CLEAR_MASK);
    return poll_clear(dev, BSN_REG_QOS_COMMIT(ini), BSN_QOS_COMMIT_CLEAR_PENDING_MASK,
                      max_polls);
}

void bsn_cong_base_set(const struct bsn_dev *dev, unsigned base)
{
    wr(dev, BSN_REG_CONG_BASE, BSN_PUT(base, BSN_CONG_BASE_BASE));
}

int bsn_mcast_set_group(const struct bsn_dev *dev, unsigned group, uint32_t mask,
                        unsigned max_polls)
{
    if (group >= BSN_REG_MCAST_MAX) {
        return BSN_ERR_ARG;
    }
    wr(dev, BSN_REG_MCAST_GROUP(group), BSN_PUT(mask, BSN_MCAST_GROUP_MASK));
    return poll_clear(dev, BSN_REG_MCAST_STATUS, BSN_MCAST_STATUS_PENDING_MASK, max_polls);
}

uint32_t bsn_mcast_get_group(const struct bsn_dev *dev, unsigned group)
{
    if (group >= BSN_REG_MCAST_MAX) {
        return 0u;
    }
    return BSN_FIELD(rd(dev, BSN_REG_MCAST_GROUP(group)), BSN_MCAST_GROUP_MASK);
}

int bsn_cong_read(const struct bsn_dev *dev, unsigned node, unsigned port, unsigned *value,
                  unsigned max_polls)
{
    uint32_t cfg0 = rd(dev, BSN_REG_CFG0);
    unsigned nodes = BSN_FIELD(cfg0, BSN_CFG0_MESH_X) * BSN_FIELD(cfg0, BSN_CFG0_MESH_Y);
    unsigned n;

    if (node >= nodes || port >= BSN_NUM_PORTS) {
        return BSN_ERR_ARG;
    }
    wr(dev, BSN_REG_CONG_SEL, BSN_PUT(node, BSN_CONG_SEL_NODE) | BSN_PUT(port, BSN_CONG_SEL_PORT));
    /* The selection crosses to noc_clk and the value returns as a snapshot: wait for one that
     * was taken with this selection. */
    for (n = 0; n < max_polls; n++) {
        uint32_t v = rd(dev, BSN_REG_CONG_VALUE);

        if (BSN_FIELD(v, BSN_CONG_VALUE_SEL_NODE) == node &&
            BSN_FIELD(v, BSN_CONG_VALUE_SEL_PORT) == port) {
            *value = BSN_FIELD(v, BSN_CONG_VALUE_VALUE);
            return BSN_OK;
        }
    }
    return BSN_ERR_TIMEOUT;
}

void bsn_err_log_read(const struct bsn_dev *dev, struct bsn_err_log *log)
{
    uint32_t status = rd(dev, BSN_REG_ERR_STATUS);
    uint32_t lo = rd(dev, BSN_REG_ERR_ADDR_LO);
    uint32_t hi = rd(dev, BSN_REG_ERR_ADDR_HI);

    log->valid = (int)BSN_FIELD(status, BSN_ERR_STATUS_VALID);
    log->is_write = (int)BSN_FIELD(status, BSN_ERR_STATUS_IS_WRITE);
    log->ini = BSN_FIELD(status, BSN_ERR_STATUS_INI);
    log->count = BSN_FIELD(status, BSN_ERR_STATUS_COUNT);
    log->addr = ((uint64_t)BSN_FIELD(hi, BSN_ERR_ADDR_HI_ADDR) << 32) |
                BSN_FIELD(lo, BSN_ERR_ADDR_LO_ADDR);
    log->id = BSN_FIELD(rd(dev, BSN_REG_ERR_ID), BSN_ERR_ID_ID);
}

void bsn_err_log_clear(const struct bsn_dev *dev)
{
    wr(dev, BSN_REG_ERR_STATUS, BSN_ERR_STATUS_VALID_MASK);
}

uint32_t bsn_irq_service(const struct bsn_dev *dev, struct bsn_err_log *log,
                         struct bsn_qos_events *qos)
{
    uint32_t status = rd(dev, BSN_REG_IRQ_STATUS);
    uint32_t seen = status;

    if (qos != NULL) {
        qos->sat = 0u;
        qos->urg = 0u;
    }
    /* Regulator events: clear the summary bits before the per-regulator bits. An event that
     * arrives in between sets both again, so it is either served by the scan below or raises the
     * interrupt once more; clearing in the other order could lose it. */
    if (status & BSN_IRQ_QOS_MASK) {
        unsigned n = bsn_num_ini(dev);
        unsigned i;

        wr(dev, BSN_REG_IRQ_STATUS, status & BSN_IRQ_QOS_MASK);
        for (i = 0; i < n; i++) {
            uint32_t qs = rd(dev, BSN_REG_QOS_STATUS(i)) & BSN_QOS_STATUS_MASK;

            if (qs != 0u) {
                wr(dev, BSN_REG_QOS_STATUS(i), qs);
            }
            if (qos != NULL) {
                qos->sat |= (uint32_t)BSN_FIELD(qs, BSN_QOS_STATUS_SAT) << i;
                qos->urg |= (uint32_t)BSN_FIELD(qs, BSN_QOS_STATUS_URG) << i;
            }
        }
    }

    /* A refused multicast access is also in the error log (served below). */
    if (status & BSN_IRQ_STATUS_MCAST_ERR_MASK) {
        wr(dev, BSN_REG_IRQ_STATUS, BSN_IRQ_STATUS_MCAST_ERR_MASK);
    }

    /* Read and clear the log, then clear the status. An error that reaches the log after the
     * log clear and before the status clear would have its status bit cleared with the old one:
     * re-read the log after the status clear and serve it again if it holds an error. */
    while (status & BSN_IRQ_STATUS_DECERR_MASK) {
        bsn_err_log_read(dev, log);
        bsn_err_log_clear(dev);
        wr(dev, BSN_REG_IRQ_STATUS, BSN_IRQ_STATUS_DECERR_MASK);
        status = (rd(dev, BSN_REG_ERR_STATUS) & BSN_ERR_STATUS_VALID_MASK) ?
                     BSN_IRQ_STATUS_DECERR_MASK : 0u;
    }
    return seen;
}

void bsn_ras_config(const struct bsn_dev *dev, const struct bsn_ras_cfg *cfg)
{
    wr(dev, BSN_REG_RAS_CTRL, BSN_PUT(cfg->dpar_en ? 1u : 0u, BSN_RAS_CTRL_DPAR_EN) |
       BSN_PUT(cfg->hpar_en ? 1u : 0u, BSN_RAS_CTRL_HPAR_EN) |
       BSN_PUT(cfg->to_en ? 1u : 0u, BSN_RAS_CTRL_TO_EN));
    wr(dev, BSN_REG_RAS_TO, BSN_PUT(cfg->prescale, BSN_RAS_TO_PRESCALE) |
       BSN_PUT(cfg->bound, BSN_RAS_TO_BOUND));
}

void bsn_ras_log_read(const struct bsn_dev *dev, struct bsn_ras_log *log)
{
    static const uint32_t cnt_ofs[7] = {
        BSN_REG_RAS_CNT_DATA_W, BSN_REG_RAS_CNT_DATA_R, BSN_REG_RAS_CNT_HDR_RTR,
        BSN_REG_RAS_CNT_HDR_TGT, BSN_REG_RAS_CNT_HDR_INI, BSN_REG_RAS_CNT_TIMEOUT,
        BSN_REG_RAS_CNT_LATE};
    uint32_t v = rd(dev, BSN_REG_RAS_LOG);
    unsigned k;

    log->valid = (int)BSN_FIELD(v, BSN_RAS_LOG_VALID);
    log->kind = BSN_FIELD(v, BSN_RAS_LOG_KIND);
    log->node = BSN_FIELD(v, BSN_RAS_LOG_NODE);
    log->port = BSN_FIELD(v, BSN_RAS_LOG_PORT);
    log->vc = BSN_FIELD(v, BSN_RAS_LOG_VC);
    for (k = 0; k < 7u; k++) {
        log->count[k] = BSN_FIELD(rd(dev, cnt_ofs[k]), BSN_RAS_CNT_DATA_W_COUNT);
    }
}

void bsn_ras_log_clear(const struct bsn_dev *dev)
{
    wr(dev, BSN_REG_RAS_LOG, BSN_RAS_LOG_VALID_MASK);
    wr(dev, BSN_REG_IRQ_STATUS, BSN_IRQ_STATUS_DPAR_MASK | BSN_IRQ_STATUS_HPAR_MASK |
       BSN_IRQ_STATUS_TIMEOUT_MASK | BSN_IRQ_STATUS_LATE_MASK);
}

int bsn_ras_inject(const struct bsn_dev *dev, unsigned node, unsigned kind, unsigned gran,
                   unsigned max_polls)
{
    unsigned i;

    if (kind > BSN_RAS_INJ_TPAR || gran > 1u || node > 63u) {
        return BSN_ERR_ARG;
    }
    wr(dev, BSN_REG_RAS_INJ, BSN_PUT(node, BSN_RAS_INJ_NODE) | BSN_PUT(kind, BSN_RAS_INJ_KIND) |
       BSN_PUT(gran, BSN_RAS_INJ_GRAN) | BSN_RAS_INJ_ARM_MASK);
    /* RAS_INJ.DONE reads 0 from the ARM write until this injection's flip is applied. */
    for (i = 0; i < max_polls; i++) {
        if ((rd(dev, BSN_REG_RAS_INJ) & BSN_RAS_INJ_DONE_MASK) != 0u) {
            return BSN_OK;
        }
    }
    return BSN_ERR_TIMEOUT;
}

void bsn_pm_set_idle(const struct bsn_dev *dev, unsigned cycles)
{
    wr(dev, BSN_REG_PM_IDLE, BSN_PUT(cycles, BSN_PM_IDLE_CYCLES));
}

int bsn_pm_gated_cycles(const struct bsn_dev *dev, unsigned node, uint32_t *count,
                        unsigned max_polls)
{
    uint32_t cfg0 = rd(dev, BSN_REG_CFG0);
    unsigned nodes = BSN_FIELD(cfg0, BSN_CFG0_MESH_X) * BSN_FIELD(cfg0, BSN_CFG0_MESH_Y);
    unsigned n;

    if (node >= nodes) {
        return BSN_ERR_ARG;
    }
    wr(dev, BSN_REG_PM_CNT_SEL, BSN_PUT(node, BSN_PM_CNT_SEL_NODE));
    /* The selection crosses to noc_clk and the count returns as a snapshot: wait for one that
     * was taken with this selection, then read it (the selection stays, so it is that node's). */
    for (n = 0; n < max_polls; n++) {
        if (BSN_FIELD(rd(dev, BSN_REG_PM_CNT_SEL), BSN_PM_CNT_SEL_SNAP_NODE) == node) {
            *count = rd(dev, BSN_REG_PM_CNT_VALUE);
            return BSN_OK;
        }
    }
    return BSN_ERR_TIMEOUT;
}

void bsn_pm_clear(const struct bsn_dev *dev)
{
    uint32_t sel = rd(dev, BSN_REG_PM_CNT_SEL) & BSN_PM_CNT_SEL_NODE_MASK;

    wr(dev, BSN_REG_PM_CNT_SEL, sel | BSN_PUT(1u, BSN_PM_CNT_SEL_CLEAR));
}

/* Polls QCH_STATUS.STATE until it is one of the two states in want_a, want_b. */
static int poll_qch(const struct bsn_dev *dev, unsigned want_a, unsigned want_b,
                    unsigned *state, unsigned max_polls)
{
    unsigned n;

    for (n = 0; n < max_polls; n++) {
        *state = BSN_FIELD(rd(dev, BSN_REG_QCH_STATUS), BSN_QCH_STATUS_STATE);
        if (*state == want_a || *state == want_b) {
            return BSN_OK;
        }
    }
    return BSN_ERR_TIMEOUT;
}

int bsn_quiesce(const struct bsn_dev *dev, unsigned deny_bound, unsigned max_polls)
{
    unsigned state = 0;
    int rc;

    wr(dev, BSN_REG_QCH_CTRL, BSN_PUT(deny_bound, BSN_QCH_CTRL_DENY_BOUND) |
                                  BSN_PUT(1u, BSN_QCH_CTRL_SW_REQ));
    rc = poll_qch(dev, BSN_QCH_STATE_QUIESCED, BSN_QCH_STATE_DENIED, &state, max_polls);
    if (rc != BSN_OK) {
        return rc;
    }
    if (state == BSN_QCH_STATE_DENIED) {
        (void)bsn_unquiesce(dev, max_polls);
        return BSN_ERR_DENIED;
    }
    return BSN_OK;
}

int bsn_unquiesce(const struct bsn_dev *dev, unsigned max_polls)
{
    uint32_t ctrl = rd(dev, BSN_REG_QCH_CTRL) & BSN_QCH_CTRL_DENY_BOUND_MASK;
    unsigned state = 0;

    wr(dev, BSN_REG_QCH_CTRL, ctrl);
    return poll_qch(dev, BSN_QCH_STATE_RUN, BSN_QCH_STATE_RUN, &state, max_polls);
}

int bsn_fault_set(const struct bsn_dev *dev, uint32_t map, unsigned max_polls)
{
    unsigned polls;

    wr(dev, BSN_REG_FAULT_STATUS, BSN_FAULT_STATUS_REFUSED_MASK);
    wr(dev, BSN_REG_FAULT_MAP, BSN_PUT(map, BSN_FAULT_MAP_MAP));
    if ((rd(dev, BSN_REG_FAULT_STATUS) & BSN_FAULT_STATUS_REFUSED_MASK) != 0u) {
        return BSN_ERR_REFUSED;
    }
    for (polls = 0; polls < max_polls; polls++) {
        if ((rd(dev, BSN_REG_FAULT_STATUS) & BSN_FAULT_STATUS_PENDING_MASK) == 0u) {
            return BSN_OK;
        }
    }
    return BSN_ERR_TIMEOUT;
}

void bsn_fault_status(const struct bsn_dev *dev, uint32_t *applied, int *pending)
{
    uint32_t st = rd(dev, BSN_REG_FAULT_STATUS);

    *applied = BSN_FIELD(st, BSN_FAULT_STATUS_APPLIED);
    *pending = (st & BSN_FAULT_STATUS_PENDING_MASK) != 0u;
}
