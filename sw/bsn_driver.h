/*
 * Basalt-NoC register driver: initialization, decode-error log access and interrupt service.
 * The caller supplies the base address of the register block (APB window, 4 KB) and, through
 * bsn_dev, the 32-bit read and write accessors of its platform.
 */
#ifndef BSN_DRIVER_H
#define BSN_DRIVER_H

#include <stdint.h>

#include "bsn_regs.h"

struct bsn_dev {
    uintptr_t base;
    uint32_t (*read32)(uintptr_t addr);
    void (*write32)(uintptr_t addr, uint32_t value);
};

struct bsn_err_log {
    int valid;         /* 1 when an error is logged */
    int is_write;      /* 1: write request, 0: read request */
    unsigned ini;      /* initiator index */
    unsigned count;    /* decode errors since the last clear, saturating at 65535 */
    uint64_t addr;     /* address of the first logged request */
    unsigned id;       /* its AXI ID */
};

/* Checks the identification register, sets the low-class cap, clears the error log and sets the
 * interrupt enable; returns 0, or -1 if the block does not answer as Basalt-NoC. */
int bsn_init(const struct bsn_dev *dev, unsigned lo_cap, int enable_irq);
/* Reads the decode-error log. */
void bsn_err_log_read(const struct bsn_dev *dev, struct bsn_err_log *log);
/* Clears the decode-error log so that the next error is logged. */
void bsn_err_log_clear(const struct bsn_dev *dev);
/* Interrupt service: reads and clears the log and the interrupt status, again while a new error
 * has reached the log meanwhile (log holds the last one read); returns the status bits that were
 * set on entry. */
uint32_t bsn_irq_service(const struct bsn_dev *dev, struct bsn_err_log *log);

#endif /* BSN_DRIVER_H */
