/*
 * Basalt-NoC register driver: initialization, decode-error log access, QoS regulator
 * programming and counters, congestion base and read-out, and interrupt service.
 * The caller supplies the base address of the register block (APB window, 4 KB) and, through
 * bsn_dev, the 32-bit read and write accessors of its platform. Functions that wait for the
 * hardware poll a register at most max_polls times and never block beyond that.
 */
#ifndef BSN_DRIVER_H
#define BSN_DRIVER_H

#include <stdint.h>

#include "bsn_regs.h"

#ifdef __cplusplus
extern "C" {
#endif

/* Bus access hook. Every register access of the driver is one call of read32 or write32 with
 * addr = base + the register's offset (word aligned, below base + 0x1000); the driver makes no
 * other access to the block. Each call must complete its access before it returns (read32
 * returns the register's value), in program order: the driver relies on a write having reached
 * the block before its next access. An accessor may block for as long as its bus needs (a
 * simulation harness runs one APB transfer per call); the driver keeps no state between calls
 * beyond what the caller passes, so its functions may be called from any thread, one at a time
 * per block. The header may be included from C++. */
struct bsn_dev {
    uintptr_t base;                                 /* address of the register block */
    uint32_t (*read32)(uintptr_t addr);             /* one 32-bit read */
    void (*write32)(uintptr_t addr, uint32_t value); /* one 32-bit write */
};

struct bsn_err_log {
    int valid;         /* 1 when an error is logged */
    int is_write;      /* 1: write request, 0: read request */
    unsigned ini;      /* initiator index */
    unsigned count;    /* decode errors since the last clear, saturating at 65535 */
    uint64_t addr;     /* address of the first logged request */
    unsigned id;       /* its AXI ID */
};

/* One regulator's setting set (QOS_CTRL, QOS_RD_RATE ... QOS_URG). All zero: disabled. */
struct bsn_qos_cfg {
    int rd_en;             /* read token bucket on */
    int wr_en;             /* write token bucket on */
    unsigned rd_rate;      /* bytes per agent_clk cycle, 8.8 fixed point (256 = 1 byte) */
    unsigned wr_rate;
    unsigned rd_depth;     /* bucket depth, bytes */
    unsigned wr_depth;
    unsigned rd_max_outst; /* outstanding reads, 0: no limit */
    unsigned wr_max_outst;
    int rd_ovr_en;         /* replace ARQOS by rd_ovr_qos */
    int wr_ovr_en;         /* replace AWQOS by wr_ovr_qos */
    unsigned rd_ovr_qos;
    unsigned wr_ovr_qos;
    unsigned urg_bound;    /* agent cycles held before escalation, 0: off */
    unsigned urg_qos;      /* AxQOS of an escalated request */
};

/* One regulator's counters (latest snapshot, saturating at 0xffffffff). */
struct bsn_qos_counters {
    uint32_t rd_bytes;
    uint32_t wr_bytes;
    uint32_t rd_stall;
    uint32_t wr_stall;
};

/* Events found by bsn_irq_service: one bit per initiator index. */
struct bsn_qos_events {
    uint32_t sat;  /* QOS_STATUS.SAT was set */
    uint32_t urg;  /* QOS_STATUS.URG was set */
};

/* Return values of the functions that wait for the hardware. */
#define BSN_OK 0
#define BSN_ERR_ARG (-1)      /* no such initiator, node or port */
#define BSN_ERR_TIMEOUT (-2)  /* still pending after max_polls reads */
#define BSN_ERR_DENIED (-3)   /* the fabric quiesce was denied */
#define BSN_ERR_REFUSED (-4)  /* the register block refused the write (FAULT_MAP) */

/* Checks the identification register, sets the low-class cap, clears the error log and every
 * interrupt status bit and, when enable_irq is non-zero, enables the decode-error and both
 * regulator interrupts; returns 0, or -1 if the block does not answer as Basalt-NoC. */
int bsn_init(const struct bsn_dev *dev, unsigned lo_cap, int enable_irq);
/* Number of initiators (CFG0.NUM_INI), the regulator indices 0 .. n-1. */
unsigned bsn_num_ini(const struct bsn_dev *dev);

/* Polls QOS_COMMIT.PENDING of regulator ini until an earlier commit has applied, writes the
 * whole setting set to its shadow registers, commits it and polls PENDING again until the
 * regulator has applied it at a quiet point; each wait reads at most max_polls times. */
int bsn_qos_program(const struct bsn_dev *dev, unsigned ini, const struct bsn_qos_cfg *cfg,
                    unsigned max_polls);
/* Reads back the shadow setting set of regulator ini. */
int bsn_qos_shadow_read(const struct bsn_dev *dev, unsigned ini, struct bsn_qos_cfg *cfg);
/* Reads the counters of regulator ini. */
int bsn_qos_counters_read(const struct bsn_dev *dev, unsigned ini, struct bsn_qos_counters *cnt);
/* Clears the counters and the saturation flag of regulator ini and polls
 * QOS_COMMIT.CLEAR_PENDING until the clear is applied. */
int bsn_qos_counters_clear(const struct bsn_dev *dev, unsigned ini, unsigned max_polls);

/* Sets the congestion base of every router's congestion monitor. */
void bsn_cong_base_set(const struct bsn_dev *dev, unsigned base);
/* Selects output port port (0 L, 1 N, 2 E, 3 S, 4 W) of router node (y * MESH_X + x) and polls
 * CONG_VALUE until it shows a value taken with that selection; *value receives it. */
int bsn_cong_read(const struct bsn_dev *dev, unsigned node, unsigned port, unsigned *value,
                  unsigned max_polls);
/* Sets the destination set of multicast group group (bit n: node n) and polls
 * MCAST_STATUS.PENDING until the new set is in effect at every initiator NI; only then may a
 * write to the group be issued that must use the new set. */
int bsn_mcast_set_group(const struct bsn_dev *dev, unsigned group, uint32_t mask,
                        unsigned max_polls);
/* Returns the destination set of multicast group group as the register block holds it. */
uint32_t bsn_mcast_get_group(const struct bsn_dev *dev, unsigned group);
/* Reads the decode-error log. */
void bsn_err_log_read(const struct bsn_dev *dev, struct bsn_err_log *log);
/* Clears the decode-error log so that the next error is logged. */
void bsn_err_log_clear(const struct bsn_dev *dev);
/* Interrupt service: reads and clears the log and the interrupt status, again while a new error
 * has reached the log meanwhile (log holds the last one read); for the regulator sources, clears
 * their status bits and every regulator's QOS_STATUS, reporting which regulators had SAT or URG
 * set in *qos (may be NULL). Returns the IRQ_STATUS bits that were set on entry. */
uint32_t bsn_irq_service(const struct bsn_dev *dev, struct bsn_err_log *log,
                         struct bsn_qos_events *qos);

/* Error protection (data parity, poison, header parity, response timeout). */
struct bsn_ras_cfg {
    int dpar_en;        /* check data parity where data leaves the fabric */
    int hpar_en;        /* check header parity at the router inputs and the NIs */
    int to_en;          /* initiator NI response timeout on */
    unsigned prescale;  /* one timeout tick every prescale + 1 noc_clk cycles (16 bits) */
    unsigned bound;     /* ticks after reservation at which a transaction expires (4 bits) */
};
/* The error-protection log and counters (latest snapshot). */
struct bsn_ras_log {
    int valid;                /* 1 when an event is logged */
    unsigned kind;            /* BSN_RAS_KIND_* of the first event */
    unsigned node;            /* node id of the detecting unit */
    unsigned port;            /* router input port (HDR_RTR), else 0 */
    unsigned vc;              /* VC of the flit or request */
    unsigned count[7];        /* events per kind since the last clear, saturating at 65535 */
};
#define BSN_RAS_KIND_DATA_W 0u
#define BSN_RAS_KIND_DATA_R 1u
#define BSN_RAS_KIND_HDR_RTR 2u
#define BSN_RAS_KIND_HDR_TGT 3u
#define BSN_RAS_KIND_HDR_INI 4u
#define BSN_RAS_KIND_TIMEOUT 5u
#define BSN_RAS_KIND_LATE 6u
#define BSN_RAS_INJ_DATA 0u  /* flip a data parity bit */
#define BSN_RAS_INJ_HPAR 1u  /* flip the routing-field parity of a header */
#define BSN_RAS_INJ_TPAR 2u  /* flip the transaction-field parity of a header */

/* Writes RAS_CTRL and RAS_TO. */
void bsn_ras_config(const struct bsn_dev *dev, const struct bsn_ras_cfg *cfg);
/* Reads RAS_LOG and every RAS_CNT_* counter. */
void bsn_ras_log_read(const struct bsn_dev *dev, struct bsn_ras_log *log);
/* Clears the log and the counters; also clears IRQ_STATUS bits DPAR, HPAR, TIMEOUT and LATE. */
void bsn_ras_log_clear(const struct bsn_dev *dev);
/* Arms one injection at the NI of node (kind BSN_RAS_INJ_*, granule gran for data parity) and
 * polls RAS_INJ.DONE until the flip has been applied; returns BSN_ERR_TIMEOUT if no flit of
 * that kind was sent within max_polls reads. */
int bsn_ras_inject(const struct bsn_dev *dev, unsigned node, unsigned kind, unsigned gran,
                   unsigned max_polls);
/* Router clock gating: idle time in noc_clk cycles before a router requests sleep (0: off). */
void bsn_pm_set_idle(const struct bsn_dev *dev, unsigned cycles);
/* Selects router node (y * MESH_X + x) and polls PM_CNT_SEL until the gated-cycle snapshot was
 * taken with that selection; *count receives the router's gated cycles. */
int bsn_pm_gated_cycles(const struct bsn_dev *dev, unsigned node, uint32_t *count,
                        unsigned max_polls);
/* Clears every router's gated-cycle counter and PM_STATUS.SAT. */
void bsn_pm_clear(const struct bsn_dev *dev);
/* Software fabric quiesce: sets the deny bound (noc_clk cycles, 0: never deny), requests the
 * quiesce and polls QCH_STATUS until QUIESCED (returns 0) or DENIED (withdraws the request and
 * returns BSN_ERR_DENIED). */
int bsn_quiesce(const struct bsn_dev *dev, unsigned deny_bound, unsigned max_polls);
/* Withdraws the software quiesce request and polls QCH_STATUS until RUN. */
int bsn_unquiesce(const struct bsn_dev *dev, unsigned max_polls);
/* Node bypass: clears FAULT_STATUS.REFUSED, writes the fault map (bit n: router of node n
 * bypassed; at most one bit) and returns BSN_ERR_REFUSED if the block refused it; else polls
 * FAULT_STATUS until the map is applied (PENDING 0; the fabric drains and resumes meanwhile). */
int bsn_fault_set(const struct bsn_dev *dev, uint32_t map, unsigned max_polls);
/* Node bypass status: the applied map and whether an accepted map is still pending. */
void bsn_fault_status(const struct bsn_dev *dev, uint32_t *applied, int *pending);

#ifdef __cplusplus
}
#endif

#endif /* BSN_DRIVER_H */
