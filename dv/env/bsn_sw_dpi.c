/*
 * bsn_sw_dpi: runs the register driver of sw/ (bsn_driver.c) inside the top-level simulation,
 * for the driver test. The SystemVerilog side is bsn_sw_bridge (dv/env).
 *
 * Each driver access must become one APB transfer of the testbench's APB agent, which takes
 * simulated time. Verilator does not allow a timing control inside a DPI-exported task, so the
 * driver's read32 and write32 hooks cannot call the agent from C. Instead one driver call runs on
 * a thread of its own, in lock step with the simulation: a hook posts its access and waits; the
 * bridge takes the access (bsn_sw_next), runs the APB transfer and hands the result back
 * (bsn_sw_reply), which lets the driver run on to its next access or its return. Exactly one of
 * the two sides runs at any time, so the run is as repeatable as a single-threaded one.
 *
 * Arguments and results of a call are slots of 32 bits (bsn_sw_arg, bsn_sw_res), in the orders
 * given by the BSN_SW_* operation comments below and the SystemVerilog constants of bsn_sw_bridge.
 * Verilator compiles the C files of a build with its C++ compiler; the DPI entry points have C
 * linkage either way.
 */
#include <pthread.h>
#include <stddef.h>
#include <stdint.h>
#include <string.h>

#include "../../sw/bsn_driver.h"

#ifdef __cplusplus
extern "C" {
#endif
int bsn_sw_call(int op);
void bsn_sw_arg(int idx, unsigned value);
unsigned bsn_sw_res(int idx);
int bsn_sw_next(unsigned *addr, unsigned *wdata);
void bsn_sw_reply(unsigned rdata);
#ifdef __cplusplus
}
#endif

/* Operations; args and results by slot. A driver return value is in result 0 (two's
 * complement). A qos_cfg is 14 slots in struct order: rd_en, wr_en, rd_rate, wr_rate, rd_depth,
 * wr_depth, rd_max_outst, wr_max_outst, rd_ovr_en, wr_ovr_en, rd_ovr_qos, wr_ovr_qos, urg_bound,
 * urg_qos. An err_log is 7 slots: valid, is_write, ini, count, addr[31:0], addr[63:32], id. */
enum {
    BSN_SW_INIT = 0,            /* args lo_cap, enable_irq */
    BSN_SW_NUM_INI = 1,         /* result 0: count */
    BSN_SW_QOS_PROGRAM = 2,     /* args ini, qos_cfg (1..14), max_polls (15) */
    BSN_SW_QOS_SHADOW_READ = 3, /* arg ini; results 1..14: qos_cfg */
    BSN_SW_QOS_COUNTERS_READ = 4,  /* arg ini; results 1..4: rd_bytes wr_bytes rd_stall wr_stall */
    BSN_SW_QOS_COUNTERS_CLEAR = 5, /* args ini, max_polls */
    BSN_SW_CONG_BASE_SET = 6,      /* arg base */
    BSN_SW_CONG_READ = 7,          /* args node, port, max_polls; result 1: value */
    BSN_SW_ERR_LOG_READ = 8,       /* results 1..7: err_log */
    BSN_SW_ERR_LOG_CLEAR = 9,
    BSN_SW_IRQ_SERVICE = 10,       /* results 0: status, 1..7: err_log, 8: qos sat, 9: qos urg */
    BSN_SW_MCAST_SET_GROUP = 11,   /* args group, mask, max_polls */
    BSN_SW_MCAST_GET_GROUP = 12,   /* arg group; result 1: mask */
    BSN_SW_NUM_OPS = 13
};

#define BSN_SW_SLOTS 16

/* Access kinds of bsn_sw_next. */
enum { BSN_SW_DONE = 0, BSN_SW_READ = 1, BSN_SW_WRITE = 2 };

static pthread_mutex_t sw_lock = PTHREAD_MUTEX_INITIALIZER;
static pthread_cond_t sw_cond = PTHREAD_COND_INITIALIZER;
static pthread_t sw_thread;
static int sw_running;     /* a call was started and not yet joined */
static int sw_op;
static uint32_t sw_args[BSN_SW_SLOTS];
static uint32_t sw_res[BSN_SW_SLOTS];
/* The one access in flight: kind (BSN_SW_DONE while none), address, data. turn_sim is 1 while
 * the simulation side runs and the driver thread waits, 0 the other way round. */
static int sw_kind;
static uint32_t sw_addr;
static uint32_t sw_data;
static int sw_turn_sim;
static int sw_finished;

/* Driver thread: post one access, wait for the simulation to complete it. */
static uint32_t sw_access(int kind, uintptr_t addr, uint32_t value)
{
    uint32_t rdata;

    pthread_mutex_lock(&sw_lock);
    sw_kind = kind;
    sw_addr = (uint32_t)addr;
    sw_data = value;
    sw_turn_sim = 1;
    pthread_cond_broadcast(&sw_cond);
    while (sw_turn_sim) {
        pthread_cond_wait(&sw_cond, &sw_lock);
    }
    rdata = sw_data;
    pthread_mutex_unlock(&sw_lock);
    return rdata;
}

static uint32_t sw_read32(uintptr_t addr)
{
    return sw_access(BSN_SW_READ, addr, 0u);
}

static void sw_write32(uintptr_t addr, uint32_t value)
{
    (void)sw_access(BSN_SW_WRITE, addr, value);
}

static void cfg_from_args(struct bsn_qos_cfg *c, const uint32_t *a)
{
    c->rd_en = (int)a[0];
    c->wr_en = (int)a[1];
    c->rd_rate = a[2];
    c->wr_rate = a[3];
    c->rd_depth = a[4];
    c->wr_depth = a[5];
    c->rd_max_outst = a[6];
    c->wr_max_outst = a[7];
    c->rd_ovr_en = (int)a[8];
    c->wr_ovr_en = (int)a[9];
    c->rd_ovr_qos = a[10];
    c->wr_ovr_qos = a[11];
    c->urg_bound = a[12];
    c->urg_qos = a[13];
}

static void cfg_to_res(const struct bsn_qos_cfg *c, uint32_t *r)
{
    r[0] = (uint32_t)c->rd_en;
    r[1] = (uint32_t)c->wr_en;
    r[2] = c->rd_rate;
    r[3] = c->wr_rate;
    r[4] = c->rd_depth;
    r[5] = c->wr_depth;
    r[6] = c->rd_max_outst;
    r[7] = c->wr_max_outst;
    r[8] = (uint32_t)c->rd_ovr_en;
    r[9] = (uint32_t)c->wr_ovr_en;
    r[10] = c->rd_ovr_qos;
    r[11] = c->wr_ovr_qos;
    r[12] = c->urg_bound;
    r[13] = c->urg_qos;
}

static void log_to_res(const struct bsn_err_log *l, uint32_t *r)
{
    r[0] = (uint32_t)l->valid;
    r[1] = (uint32_t)l->is_write;
    r[2] = l->ini;
    r[3] = l->count;
    r[4] = (uint32_t)l->addr;
    r[5] = (uint32_t)(l->addr >> 32);
    r[6] = l->id;
}

/* Driver thread: one driver call, then the end of the call as the last event. */
static void *sw_main(void *unused)
{
    struct bsn_dev dev;
    struct bsn_qos_cfg cfg;
    struct bsn_qos_counters cnt;
    struct bsn_err_log log;
    struct bsn_qos_events ev;
    unsigned value = 0;
    const uint32_t *a = sw_args;
    uint32_t *r = sw_res;

    (void)unused;
    memset(&cfg, 0, sizeof cfg);
    memset(&cnt, 0, sizeof cnt);
    memset(&log, 0, sizeof log);
    memset(&ev, 0, sizeof ev);
    dev.base = 0;
    dev.read32 = sw_read32;
    dev.write32 = sw_write32;
    switch (sw_op) {
    case BSN_SW_INIT:
        r[0] = (uint32_t)bsn_init(&dev, a[0], (int)a[1]);
        break;
    case BSN_SW_NUM_INI:
        r[0] = bsn_num_ini(&dev);
        break;
    case BSN_SW_QOS_PROGRAM:
        cfg_from_args(&cfg, &a[1]);
        r[0] = (uint32_t)bsn_qos_program(&dev, a[0], &cfg, a[15]);
        break;
    case BSN_SW_QOS_SHADOW_READ:
        r[0] = (uint32_t)bsn_qos_shadow_read(&dev, a[0], &cfg);
        cfg_to_res(&cfg, &r[1]);
        break;
    case BSN_SW_QOS_COUNTERS_READ:
        r[0] = (uint32_t)bsn_qos_counters_read(&dev, a[0], &cnt);
        r[1] = cnt.rd_bytes;
        r[2] = cnt.wr_bytes;
        r[3] = cnt.rd_stall;
        r[4] = cnt.wr_stall;
        break;
    case BSN_SW_QOS_COUNTERS_CLEAR:
        r[0] = (uint32_t)bsn_qos_counters_clear(&dev, a[0], a[1]);
        break;
    case BSN_SW_CONG_BASE_SET:
        bsn_cong_base_set(&dev, a[0]);
        break;
    case BSN_SW_CONG_READ:
        r[0] = (uint32_t)bsn_cong_read(&dev, a[0], a[1], &value, a[2]);
        r[1] = value;
        break;
    case BSN_SW_ERR_LOG_READ:
        bsn_err_log_read(&dev, &log);
        log_to_res(&log, &r[1]);
        break;
    case BSN_SW_ERR_LOG_CLEAR:
        bsn_err_log_clear(&dev);
        break;
    case BSN_SW_IRQ_SERVICE:
        r[0] = bsn_irq_service(&dev, &log, &ev);
        log_to_res(&log, &r[1]);
        r[8] = ev.sat;
        r[9] = ev.urg;
        break;
    case BSN_SW_MCAST_SET_GROUP:
        r[0] = (uint32_t)bsn_mcast_set_group(&dev, a[0], a[1], a[2]);
        break;
    case BSN_SW_MCAST_GET_GROUP:
        r[1] = bsn_mcast_get_group(&dev, a[0]);
        break;
    default:
        break;
    }
    pthread_mutex_lock(&sw_lock);
    sw_kind = BSN_SW_DONE;
    sw_finished = 1;
    sw_turn_sim = 1;
    pthread_cond_broadcast(&sw_cond);
    pthread_mutex_unlock(&sw_lock);
    return NULL;
}

/* Starts driver call op with the arguments set so far; results are cleared. Returns 0, or -1
 * when the operation is unknown, a call is still running or the thread cannot start. The driver
 * thread runs at once up to its first access (or its end), touching nothing of the simulation;
 * the caller then takes that event with bsn_sw_next. */
int bsn_sw_call(int op)
{
    int k;

    if (op < 0 || op >= BSN_SW_NUM_OPS || sw_running) {
        return -1;
    }
    for (k = 0; k < BSN_SW_SLOTS; k++) {
        sw_res[k] = 0u;
    }
    sw_op = op;
    sw_kind = BSN_SW_DONE;
    sw_finished = 0;
    sw_turn_sim = 0;
    if (pthread_create(&sw_thread, NULL, sw_main, NULL) != 0) {
        return -1;
    }
    sw_running = 1;
    return 0;
}

void bsn_sw_arg(int idx, unsigned value)
{
    if (idx >= 0 && idx < BSN_SW_SLOTS) {
        sw_args[idx] = value;
    }
}

unsigned bsn_sw_res(int idx)
{
    return (idx >= 0 && idx < BSN_SW_SLOTS) ? sw_res[idx] : 0u;
}

/* Lets the driver thread run to its next access or its end and returns that event: BSN_SW_READ
 * or BSN_SW_WRITE with *addr (and *wdata for a write), or BSN_SW_DONE once the call has returned
 * (its results are then readable). Returns BSN_SW_DONE at once when no call is running. */
int bsn_sw_next(unsigned *addr, unsigned *wdata)
{
    int kind;
    int finished;

    if (!sw_running) {
        return BSN_SW_DONE;
    }
    pthread_mutex_lock(&sw_lock);
    while (!sw_turn_sim) {
        pthread_cond_wait(&sw_cond, &sw_lock);
    }
    kind = sw_kind;
    finished = sw_finished;
    *addr = sw_addr;
    *wdata = sw_data;
    pthread_mutex_unlock(&sw_lock);
    if (finished) {
        pthread_join(sw_thread, NULL);
        sw_running = 0;
        return BSN_SW_DONE;
    }
    return kind;
}

/* Completes the access that bsn_sw_next returned (rdata for a read, ignored for a write) and
 * hands the turn back to the driver thread. */
void bsn_sw_reply(unsigned rdata)
{
    pthread_mutex_lock(&sw_lock);
    sw_data = rdata;
    sw_turn_sim = 0;
    pthread_cond_broadcast(&sw_cond);
    pthread_mutex_unlock(&sw_lock);
}
