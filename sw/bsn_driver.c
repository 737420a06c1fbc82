/* Basalt-NoC register driver (see bsn_driver.h). */
#include "bsn_driver.h"

#define BSN_FIELD(value, reg_field) \
    (((value) & reg_field##_MASK) >> reg_field##_SHIFT)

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
    wr(dev, BSN_REG_TGT_LO_CAP, (lo_cap << BSN_TGT_LO_CAP_CAP_SHIFT) & BSN_TGT_LO_CAP_CAP_MASK);
    bsn_err_log_clear(dev);
    wr(dev, BSN_REG_IRQ_STATUS, BSN_IRQ_STATUS_DECERR_MASK);
    wr(dev, BSN_REG_IRQ_ENABLE, enable_irq ? BSN_IRQ_ENABLE_DECERR_MASK : 0u);
    return 0;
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

uint32_t bsn_irq_service(const struct bsn_dev *dev, struct bsn_err_log *log)
{
    uint32_t status = rd(dev, BSN_REG_IRQ_STATUS);
    uint32_t seen = status;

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
