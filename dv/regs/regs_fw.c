/* Register block test program, written against the software header */
#include <stdio.h>
#include <string.h>

#include "cmb_ddrc_regs.h"
#include "svdpi.h"

/* Operations the testbench carries out on the APB bus and its models */
enum {
  OP_WRITE = 1,
  OP_READ = 2,
  OP_POLL = 3,
  OP_EVENT = 4,
  OP_OBSERVE = 5,
  OP_RESET = 6,
  OP_IDLE = 7,
  OP_DRIVE = 8
};

/* Testbench observations, matched by regs_tb.sv */
enum {
  OBS_RESET_RISE = 0,  /* dram_reset_n of channel 0 */
  OBS_RESET_FALL = 1,
  OBS_RESET_RISE1 = 2, /* dram_reset_n of channel 1, two-channel build */
  OBS_RESET_FALL1 = 3,
  OBS_CMD_OUTSIDE_HOLD = 4,
  OBS_HOLD_CYCLES = 5,
  OBS_FREEZE = 6,
  OBS_IRQ = 7,
  OBS_HOLD = 10,
  OBS_SCRUB_PAUSE = 11,
  OBS_CMD_FIELDS = 16, /* + 8 * subchannel + n */
  OBS_CMD_ADDR = 48,   /* + 8 * subchannel + n */
  OBS_CFG = 80,        /* + configuration field, see check_config_fields */
  OBS_CMD_COUNT = 200, /* + subchannel */
  OBS_LAST_CMD = 210,  /* + subchannel */
  OBS_PREV_CMD = 220,  /* + subchannel */
  OBS_TIM = 240        /* + timing register */
};

/* Configuration fields the testbench reads from the block's cfg output */
enum {
  CFG_WQ_HIGH = 0,
  CFG_WQ_LOW = 1,
  CFG_STARVE_CAP = 2,
  CFG_PAGE_TIMEOUT = 3,
  CFG_HIT_CAP = 4,
  CFG_PAGE_CLOSE = 5,
  CFG_REF_ENABLE = 6,
  CFG_REF_POSTPONE = 7,
  CFG_REF_PULLIN = 8,
  CFG_REF_INTERVAL = 9,
  CFG_RD_LAT = 10,
  CFG_WR_DLY = 11,
  CFG_CAPACITY = 12,
  CFG_REF_SAME_BANK = 13,
  CFG_RH_RFM_THRESH = 14,
  CFG_RH_BLOCK_THRESH = 15,
  CFG_RH_RFM_SAME_BANK = 16,
  CFG_RH_REF_DEC = 17,
  CFG_RH_RFM_DEC = 18,
  CFG_ARB_AGE = 19,
  CFG_CAP_WINDOW = 20,
  CFG_CAP_LINES0 = 21, /* + port */
  CFG_SCRUB_ENABLE = 25,
  CFG_SCRUB_INTERVAL = 26,
  CFG_PD_IDLE = 27,
  CFG_SR_IDLE = 28,
  CFG_IRQ_ENABLE = 29,
  CFG_CORR_THRESHOLD = 30,
  CFG_CAP_LINES4 = 31, /* + port - 4 */
  CFG_RD_LAT1 = 35,
  CFG_WR_DLY1 = 36,
  CFG_CH_SEL = 37,
  CFG_CH_XOR = 38,
  CFG_FIELDS = 39
};

/* Stand-ins the testbench drives in place of the rest of the controller */
enum {
  DRV_PORT_IDLE = 0,
  DRV_SCHED_IDLE = 1,
  DRV_REF_DUE = 2,
  DRV_SR_OK = 3,
  DRV_DEBT0 = 4,
  DRV_DEBT1 = 5,
  DRV_SCRUB_ADDR = 6,
  DRV_SCRUB_PASS = 7,
  DRV_TIMING_QUIET = 8, /* bit per subchannel */
  DRV_DEBT2 = 9,
  DRV_DEBT3 = 10
};

/* Refresh debt and idle levels the testbench drives, or those of the idle
   controller when the whole top is tested */
#define TB_DEBT0 3u
#define TB_DEBT1 5u
#define TB_DEBT2 1u
#define TB_DEBT3 4u
#define TB_IDLE 1u
static unsigned tb_debt0;
static unsigned tb_debt1;
static unsigned tb_debt2;
static unsigned tb_debt3;
static int tb_whole_top;

/* Build under test: the two-channel build has four subchannels and eight ports */
static int tb_dual;
static unsigned tb_subchannels;
static unsigned tb_all_sc; /* one bit per subchannel */

typedef struct {
  int kind;
  unsigned addr;
  unsigned data;
  unsigned strb;
  unsigned arg;
  unsigned expect;
  unsigned mask;
  int expect_err;
  int expect_waits; /* -1 when not checked */
  char what[64];
} fw_op_t;

#define MAX_OPS 8192
static fw_op_t ops[MAX_OPS];
static int num_ops;
static int next_op;
static int passed;
static int failed;

static fw_op_t *add(int kind, unsigned addr, const char *what) {
  fw_op_t *op = &ops[num_ops++];
  memset(op, 0, sizeof(*op));
  op->kind = kind;
  op->addr = addr;
  op->strb = 0xFu;
  op->mask = 0xFFFFFFFFu;
  op->expect_waits = -1;
  snprintf(op->what, sizeof(op->what), "%s", what);
  return op;
}

static void wr(unsigned addr, unsigned data, const char *what) {
  add(OP_WRITE, addr, what)->data = data;
}

static void wr_strb(unsigned addr, unsigned data, unsigned strb, const char *what) {
  fw_op_t *op = add(OP_WRITE, addr, what);
  op->data = data;
  op->strb = strb;
}

static void rd(unsigned addr, unsigned expect, unsigned mask, const char *what) {
  fw_op_t *op = add(OP_READ, addr, what);
  op->expect = expect & mask;
  op->mask = mask;
}

static void poll(unsigned addr, unsigned expect, unsigned mask, unsigned tries, const char *what) {
  fw_op_t *op = add(OP_POLL, addr, what);
  op->expect = expect & mask;
  op->mask = mask;
  op->arg = tries;
}

static void observe(unsigned which, unsigned expect, const char *what) {
  add(OP_OBSERVE, which, what)->expect = expect;
}

static void wr_err(unsigned addr, unsigned data, const char *what) {
  fw_op_t *op = add(OP_WRITE, addr, what);
  op->data = data;
  op->expect_err = 1;
}

/* Either outcome is legal, the checks that matter are the assertions */
static void wr_any(unsigned addr, unsigned data, const char *what) {
  fw_op_t *op = add(OP_WRITE, addr, what);
  op->data = data;
  op->expect_err = -1;
}

static void idle_cycles(unsigned cycles) { add(OP_IDLE, 0, "idle")->arg = cycles; }

static void drive(unsigned which, unsigned value) { add(OP_DRIVE, which, "drive")->data = value; }

/* sc_mask selects the subchannels that report the event in the same cycle */
static void event(unsigned sc_mask, unsigned kind, unsigned device, unsigned bg, unsigned ba,
                  unsigned row, unsigned col) {
  fw_op_t *op = add(OP_EVENT, sc_mask, "event");
  op->data = (kind << CMB_ERR_LOG0_KIND_SHIFT) | (device << CMB_ERR_LOG0_DEVICE_SHIFT) |
             (bg << CMB_ERR_LOG0_BG_SHIFT) | (ba << CMB_ERR_LOG0_BA_SHIFT) |
             (col << CMB_ERR_LOG0_COL_SHIFT);
  op->arg = row;
}

static unsigned log0(unsigned kind, unsigned sc, unsigned device, unsigned bg, unsigned ba,
                     unsigned col) {
  return CMB_ERR_LOG0_VALID_MASK | (kind << CMB_ERR_LOG0_KIND_SHIFT) |
         (sc << CMB_ERR_LOG0_SC_SHIFT) | (device << CMB_ERR_LOG0_DEVICE_SHIFT) |
         (bg << CMB_ERR_LOG0_BG_SHIFT) | (ba << CMB_ERR_LOG0_BA_SHIFT) |
         (col << CMB_ERR_LOG0_COL_SHIFT);
}

static unsigned id_reset(int edge, int dual) {
  if (dual) return CMB_ID_RESET_DUAL;
  return edge ? CMB_ID_RESET_EDGE : CMB_ID_RESET_SERVER;
}

static unsigned map_sel0_reset(int edge, int dual) {
  if (dual) return CMB_MAP_SEL0_RESET_DUAL;
  return edge ? CMB_MAP_SEL0_RESET_EDGE : CMB_MAP_SEL0_RESET_SERVER;
}

static unsigned capacity_reset(int edge, int dual) {
  if (dual) return CMB_CAPACITY_RESET_DUAL;
  return edge ? CMB_CAPACITY_RESET_EDGE : CMB_CAPACITY_RESET_SERVER;
}

/* Every register with its reset value and writable bits (0 for read-only) */
typedef struct {
  const char *name;
  unsigned addr;
  unsigned reset;
  unsigned writable;
} reg_t;

static reg_t regs[112];
static int num_regs;

static void reg(const char *name, unsigned addr, unsigned reset, unsigned writable) {
  reg_t *r = &regs[num_regs++];
  r->name = name;
  r->addr = addr;
  r->reset = reset;
  r->writable = writable;
}

static void build_reg_table(int edge, int dual) {
  static const char *tim_names[CMB_TIM_COUNT] = {
      "TIM_RCD",   "TIM_RP",    "TIM_RAS",   "TIM_RC",     "TIM_RRD_S",
      "TIM_RRD_L", "TIM_CCD_S", "TIM_CCD_L", "TIM_WTR_S",  "TIM_WTR_L",
      "TIM_FAW",   "TIM_RTP",   "TIM_WR",    "TIM_RFC_AB", "TIM_RFC_SB",
      "TIM_RTW",   "TIM_CWL",   "TIM_XS",    "TIM_XP",     "TIM_REFSBRD"};
  static const unsigned tim_reset[CMB_TIM_COUNT] = {
      CMB_TIM_RCD_RESET,   CMB_TIM_RP_RESET,    CMB_TIM_RAS_RESET,   CMB_TIM_RC_RESET,
      CMB_TIM_RRD_S_RESET, CMB_TIM_RRD_L_RESET, CMB_TIM_CCD_S_RESET, CMB_TIM_CCD_L_RESET,
      CMB_TIM_WTR_S_RESET, CMB_TIM_WTR_L_RESET, CMB_TIM_FAW_RESET,   CMB_TIM_RTP_RESET,
      CMB_TIM_WR_RESET,    CMB_TIM_RFC_AB_RESET, CMB_TIM_RFC_SB_RESET, CMB_TIM_RTW_RESET,
      CMB_TIM_CWL_RESET,   CMB_TIM_XS_RESET,    CMB_TIM_XP_RESET,    CMB_TIM_REFSBRD_RESET};
  static const unsigned tim_mask[CMB_TIM_COUNT] = {
      CMB_TIM_RCD_MASK,   CMB_TIM_RP_MASK,     CMB_TIM_RAS_MASK,    CMB_TIM_RC_MASK,
      CMB_TIM_RRD_S_MASK, CMB_TIM_RRD_L_MASK,  CMB_TIM_CCD_S_MASK,  CMB_TIM_CCD_L_MASK,
      CMB_TIM_WTR_S_MASK, CMB_TIM_WTR_L_MASK,  CMB_TIM_FAW_MASK,    CMB_TIM_RTP_MASK,
      CMB_TIM_WR_MASK,    CMB_TIM_RFC_AB_MASK, CMB_TIM_RFC_SB_MASK, CMB_TIM_RTW_MASK,
      CMB_TIM_CWL_MASK,   CMB_TIM_XS_MASK,     CMB_TIM_XP_MASK,     CMB_TIM_REFSBRD_MASK};
  static const unsigned row_server[CMB_MAP_ROW_COUNT] = {
      CMB_MAP_ROW0_RESET_SERVER, CMB_MAP_ROW1_RESET_SERVER, CMB_MAP_ROW2_RESET_SERVER,
      CMB_MAP_ROW3_RESET_SERVER, CMB_MAP_ROW4_RESET_SERVER};
  static const unsigned row_edge[CMB_MAP_ROW_COUNT] = {
      CMB_MAP_ROW0_RESET_EDGE, CMB_MAP_ROW1_RESET_EDGE, CMB_MAP_ROW2_RESET_EDGE,
      CMB_MAP_ROW3_RESET_EDGE, CMB_MAP_ROW4_RESET_EDGE};
  static const unsigned row_dual[CMB_MAP_ROW_COUNT] = {
      CMB_MAP_ROW0_RESET_DUAL, CMB_MAP_ROW1_RESET_DUAL, CMB_MAP_ROW2_RESET_DUAL,
      CMB_MAP_ROW3_RESET_DUAL, CMB_MAP_ROW4_RESET_DUAL};
  static const char *row_names[CMB_MAP_ROW_COUNT] = {"MAP_ROW0", "MAP_ROW1", "MAP_ROW2",
                                                     "MAP_ROW3", "MAP_ROW4"};
  static const char *xor_bg_names[3] = {"XOR_BG0", "XOR_BG1", "XOR_BG2"};
  static const char *xor_ba_names[2] = {"XOR_BA0", "XOR_BA1"};
  unsigned i;

  num_regs = 0;
  reg("ID", CMB_REG_ID, id_reset(edge, dual), 0);
  reg("CTRL", CMB_REG_CTRL, CMB_CTRL_RESET, CMB_CTRL_TRAFFIC_EN_MASK);
  reg("LIST_CTRL", CMB_REG_LIST_CTRL, CMB_LIST_CTRL_RESET, 0);
  for (i = 0; i < CMB_TIM_COUNT; i++) {
    reg(tim_names[i], CMB_REG_TIM(i), tim_reset[i], tim_mask[i]);
  }
  reg("OCC0", CMB_REG_OCC0, CMB_OCC0_RESET, 0xFFFFFFFFu);
  reg("OCC1", CMB_REG_OCC1, CMB_OCC1_RESET, 0xFFFFFFFFu);
  reg("OCC2", CMB_REG_OCC2, CMB_OCC2_RESET, CMB_OCC_MASK(CMB_CMD_PDX));
  reg("PHY_DLY", CMB_REG_PHY_DLY, CMB_PHY_DLY_RESET,
      CMB_PHY_DLY_RD_LAT_MASK | CMB_PHY_DLY_WR_DLY_MASK);
  if (dual) {
    reg("PHY_DLY1", CMB_REG_PHY_DLY1, CMB_PHY_DLY_RESET,
        CMB_PHY_DLY_RD_LAT_MASK | CMB_PHY_DLY_WR_DLY_MASK);
  }
  reg("MAP_SEL0", CMB_REG_MAP_SEL0, map_sel0_reset(edge, dual),
      CMB_MAP_SEL0_SC_MASK | CMB_MAP_SEL0_BG0_MASK | CMB_MAP_SEL0_BG1_MASK | CMB_MAP_SEL0_BG2_MASK);
  reg("MAP_SEL1", CMB_REG_MAP_SEL1,
      dual ? CMB_MAP_SEL1_RESET_DUAL
           : (edge ? CMB_MAP_SEL1_RESET_EDGE : CMB_MAP_SEL1_RESET_SERVER),
      CMB_MAP_SEL1_BA0_MASK | CMB_MAP_SEL1_BA1_MASK);
  reg("MAP_COL0", CMB_REG_MAP_COL0, dual ? CMB_MAP_COL0_RESET_DUAL : CMB_MAP_COL0_RESET,
      CMB_MAP_COL0_WRITABLE);
  reg("MAP_COL1", CMB_REG_MAP_COL1,
      dual ? CMB_MAP_COL1_RESET_DUAL
           : (edge ? CMB_MAP_COL1_RESET_EDGE : CMB_MAP_COL1_RESET_SERVER),
      CMB_MAP_COL1_WRITABLE);
  for (i = 0; i < CMB_MAP_ROW_COUNT; i++) {
    reg(row_names[i], CMB_REG_MAP_ROW(i), dual ? row_dual[i] : (edge ? row_edge[i] : row_server[i]),
        i == 4 ? CMB_MAP_ROW4_WRITABLE : CMB_MAP_ROW_WRITABLE);
  }
  reg("XOR_SC", CMB_REG_XOR_SC, CMB_XOR_RESET, CMB_XOR_ROW_MASK);
  for (i = 0; i < 3; i++) reg(xor_bg_names[i], CMB_REG_XOR_BG(i), CMB_XOR_RESET, CMB_XOR_ROW_MASK);
  for (i = 0; i < 2; i++) reg(xor_ba_names[i], CMB_REG_XOR_BA(i), CMB_XOR_RESET, CMB_XOR_ROW_MASK);
  if (dual) {
    reg("MAP_CH", CMB_REG_MAP_CH, CMB_MAP_CH_RESET_DUAL, CMB_MAP_CH_MASK);
    reg("XOR_CH", CMB_REG_XOR_CH, CMB_XOR_RESET, CMB_XOR_ROW_MASK);
  }
  reg("CAPACITY", CMB_REG_CAPACITY, capacity_reset(edge, dual),
      dual ? CMB_CAPACITY_LINES_MASK_DUAL : CMB_CAPACITY_LINES_MASK);
  reg("SCHED", CMB_REG_SCHED, edge ? CMB_SCHED_RESET_EDGE : CMB_SCHED_RESET_SERVER,
      CMB_SCHED_WQ_HIGH_MASK | CMB_SCHED_WQ_LOW_MASK | CMB_SCHED_STARVE_CAP_MASK);
  reg("PAGE", CMB_REG_PAGE, CMB_PAGE_RESET,
      CMB_PAGE_TIMEOUT_MASK | CMB_PAGE_HIT_CAP_MASK | CMB_PAGE_CLOSE_MASK);
  reg("REFRESH", CMB_REG_REFRESH, CMB_REFRESH_RESET,
      CMB_REFRESH_EN_MASK | CMB_REFRESH_SAME_BANK_MASK | CMB_REFRESH_POSTPONE_MASK |
          CMB_REFRESH_PULLIN_MASK);
  reg("REF_INTERVAL", CMB_REG_REF_INTERVAL, CMB_REF_INTERVAL_RESET, CMB_REF_INTERVAL_MASK);
  reg("ROW_HAMMER0", CMB_REG_ROW_HAMMER0, CMB_ROW_HAMMER0_RESET,
      CMB_ROW_HAMMER0_RFM_THRESH_MASK | CMB_ROW_HAMMER0_BLOCK_THRESH_MASK |
          CMB_ROW_HAMMER0_RFM_SAME_BANK_MASK);
  reg("ROW_HAMMER1", CMB_REG_ROW_HAMMER1, CMB_ROW_HAMMER1_RESET,
      CMB_ROW_HAMMER1_REF_DEC_MASK | CMB_ROW_HAMMER1_RFM_DEC_MASK);
  reg("ARB_AGE", CMB_REG_ARB_AGE, CMB_ARB_AGE_RESET, CMB_ARB_AGE_LIMIT_MASK);
  reg("CAP_WINDOW", CMB_REG_CAP_WINDOW, CMB_CAP_WINDOW_RESET, CMB_CAP_WINDOW_MASK);
  reg("CAP_LINES", CMB_REG_CAP_LINES, CMB_CAP_LINES_RESET,
      dual ? CMB_CAP_LINES_WRITABLE_DUAL
           : (edge ? CMB_CAP_LINES_WRITABLE_EDGE : CMB_CAP_LINES_WRITABLE_SERVER));
  if (dual) {
    reg("CAP_LINES1", CMB_REG_CAP_LINES1, CMB_CAP_LINES1_RESET, CMB_CAP_LINES1_WRITABLE_DUAL);
  }
  reg("SCRUB_CTRL", CMB_REG_SCRUB_CTRL, CMB_SCRUB_CTRL_RESET,
      CMB_SCRUB_CTRL_EN_MASK | CMB_SCRUB_CTRL_INTERVAL_MASK);
  reg("SCRUB_ADDR", CMB_REG_SCRUB_ADDR, CMB_SCRUB_ADDR_RESET, 0);
  reg("SCRUB_PASS", CMB_REG_SCRUB_PASS, CMB_SCRUB_PASS_RESET, 0);
  reg("PD_IDLE", CMB_REG_PD_IDLE, CMB_PD_IDLE_RESET, CMB_PD_IDLE_MASK);
  reg("SR_IDLE", CMB_REG_SR_IDLE, CMB_SR_IDLE_RESET, CMB_SR_IDLE_MASK);
  reg("POWER_CMD", CMB_REG_POWER_CMD, CMB_POWER_CMD_RESET, 0);
  reg("ERR_STATUS", CMB_REG_ERR_STATUS, CMB_ERR_STATUS_RESET, 0);
  reg("ERR_COUNT_CORR", CMB_REG_ERR_COUNT_CORR, CMB_ERR_COUNT_RESET, 0);
  reg("ERR_COUNT_UNCORR", CMB_REG_ERR_COUNT_UNCORR, CMB_ERR_COUNT_RESET, 0);
  reg("ERR_COUNT_POISON", CMB_REG_ERR_COUNT_POISON, CMB_ERR_COUNT_RESET, 0);
  reg("ERR_COUNT_PHY", CMB_REG_ERR_COUNT_PHY, CMB_ERR_COUNT_RESET, 0);
  reg("ERR_LOG0", CMB_REG_ERR_LOG0, CMB_ERR_LOG0_RESET, 0);
  reg("ERR_LOG1", CMB_REG_ERR_LOG1, CMB_ERR_LOG1_RESET, 0);
  reg("IRQ_ENABLE", CMB_REG_IRQ_ENABLE, CMB_IRQ_ENABLE_RESET, CMB_IRQ_ALL_MASK);
  reg("CORR_THRESH", CMB_REG_CORR_THRESH, CMB_CORR_THRESH_RESET, CMB_CORR_THRESH_MASK);
}

static void check_reset_values(const char *when) {
  char what[64];
  int i;
  for (i = 0; i < num_regs; i++) {
    snprintf(what, sizeof(what), "%s reset %s", when, regs[i].name);
    rd(regs[i].addr, regs[i].reset, 0xFFFFFFFFu, what);
  }
  snprintf(what, sizeof(what), "%s reset STATUS", when);
  rd(CMB_REG_STATUS,
     (TB_IDLE << CMB_STATUS_IDLE_SHIFT) | (tb_debt0 << CMB_STATUS_REF_DEBT0_SHIFT) |
         (tb_debt1 << CMB_STATUS_REF_DEBT1_SHIFT) | (tb_debt2 << CMB_STATUS_REF_DEBT2_SHIFT) |
         (tb_debt3 << CMB_STATUS_REF_DEBT3_SHIFT),
     0xFFFFFFFFu, what);

  /* The stand-in debts are at the limit of 2, so the refresh source is set */
  snprintf(what, sizeof(what), "%s reset IRQ_STATUS", when);
  rd(CMB_REG_IRQ_STATUS, tb_whole_top ? CMB_IRQ_STATUS_RESET : CMB_IRQ_REF_DEBT_MASK,
     0xFFFFFFFFu, what);
  observe(OBS_IRQ, 0, "irq low after reset");
}

static void check_read_write(void) {
  char what[64];
  int i;
  for (i = 0; i < num_regs; i++) {
    reg_t *r = &regs[i];
    if (r->writable == 0) {
      /* Read-only registers ignore writes without an error, except the
         clearing registers, which are covered with the error log. */
      if ((r->addr == CMB_REG_ID) || (r->addr == CMB_REG_SCRUB_ADDR) ||
          (r->addr == CMB_REG_SCRUB_PASS)) {
        snprintf(what, sizeof(what), "write ignored %s", r->name);
        wr(r->addr, 0xFFFFFFFFu, what);
        rd(r->addr, r->reset, 0xFFFFFFFFu, what);
      }
      continue;
    }
    snprintf(what, sizeof(what), "ones %s", r->name);
    wr(r->addr, 0xFFFFFFFFu, what);
    rd(r->addr, r->writable, 0xFFFFFFFFu, what);
    snprintf(what, sizeof(what), "zeros %s", r->name);
    wr(r->addr, 0, what);
    rd(r->addr, 0, 0xFFFFFFFFu, what);
    snprintf(what, sizeof(what), "strobe byte 1 %s", r->name);
    wr_strb(r->addr, 0xFFFFFFFFu, 0x2u, what);
    rd(r->addr, r->writable & 0x0000FF00u, 0xFFFFFFFFu, what);
    snprintf(what, sizeof(what), "strobe bytes 0 3 %s", r->name);
    wr_strb(r->addr, 0xA5A5A5A5u, 0x9u, what);
    rd(r->addr, r->writable & 0xA500FFA5u, 0xFFFFFFFFu, what);
    snprintf(what, sizeof(what), "restore %s", r->name);
    wr(r->addr, r->reset, what);
    rd(r->addr, r->reset, 0xFFFFFFFFu, what);
  }
}

/* Map and capacity writes need traffic off and an idle block */
static void check_map_lock(int edge) {
  unsigned capacity = tb_dual ? 0x87654321u : 0x00123456u;
  unsigned sel0 = 0x00010203u;
  unsigned ch_sel = 0x17u;
  unsigned ch_xor = 0x1A5A5u;

  rd(CMB_REG_STATUS, CMB_STATUS_IDLE_MASK, CMB_STATUS_IDLE_MASK | CMB_STATUS_TRAFFIC_EN_MASK,
     "map lock starts idle with traffic off");
  wr(CMB_REG_CAPACITY, capacity, "capacity written with traffic off");
  wr(CMB_REG_MAP_SEL0, sel0, "map written with traffic off");
  if (tb_dual) {
    wr(CMB_REG_MAP_CH, ch_sel, "channel select written with traffic off");
    wr(CMB_REG_XOR_CH, ch_xor, "channel XOR written with traffic off");
    observe(OBS_CFG + CFG_CH_SEL, ch_sel, "channel select to the units");
    observe(OBS_CFG + CFG_CH_XOR, ch_xor, "channel XOR to the units");
  }
  wr(CMB_REG_CTRL, CMB_CTRL_TRAFFIC_EN_MASK, "map lock traffic on");
  wr_err(CMB_REG_CAPACITY, 0x00000010u, "capacity refused with traffic on");
  wr_err(CMB_REG_MAP_SEL0, 0, "map select refused with traffic on");
  wr_err(CMB_REG_MAP_ROW(4), 0, "last map row word refused with traffic on");
  wr_err(CMB_REG_XOR_SC, 1, "map XOR refused with traffic on");
  rd(CMB_REG_CAPACITY, capacity, 0xFFFFFFFFu, "capacity kept after refusal");
  rd(CMB_REG_MAP_SEL0, sel0, 0x001F1F1Fu, "map kept after refusal");
  if (tb_dual) {
    wr_err(CMB_REG_MAP_CH, 9, "channel select refused with traffic on");
    wr_err(CMB_REG_XOR_CH, 0x10001u, "channel XOR refused with traffic on");
    rd(CMB_REG_MAP_CH, ch_sel, 0xFFFFFFFFu, "channel select kept after refusal");
    rd(CMB_REG_XOR_CH, ch_xor, 0xFFFFFFFFu, "channel XOR kept after refusal");
    observe(OBS_CFG + CFG_CH_SEL, ch_sel, "channel select to the units kept");
    observe(OBS_CFG + CFG_CH_XOR, ch_xor, "channel XOR to the units kept");
    observe(OBS_CFG + CFG_CAPACITY, capacity, "capacity to the units kept");
  }
  wr(CMB_REG_SR_IDLE, 0, "other registers written with traffic on");
  wr(CMB_REG_CTRL, 0, "map lock traffic off");
  if (!tb_whole_top) {
    drive(DRV_SCHED_IDLE, 0);
    wr_err(CMB_REG_CAPACITY, 0x00000010u, "capacity refused with work in a subchannel");
    drive(DRV_SCHED_IDLE, 1);
    drive(DRV_PORT_IDLE, 0);
    wr_err(CMB_REG_MAP_COL0, 0, "map refused with work in a port");
    if (tb_dual) {
      wr_err(CMB_REG_MAP_CH, 0, "channel select refused with work in a port");
      drive(DRV_PORT_IDLE, 1);
      drive(DRV_SCHED_IDLE, 0);
      wr_err(CMB_REG_XOR_CH, 0, "channel XOR refused with work in a subchannel");
      drive(DRV_SCHED_IDLE, 1);
      rd(CMB_REG_MAP_CH, ch_sel, 0xFFFFFFFFu, "channel select kept while busy");
      rd(CMB_REG_XOR_CH, ch_xor, 0xFFFFFFFFu, "channel XOR kept while busy");
    }
    drive(DRV_PORT_IDLE, 1);
    rd(CMB_REG_CAPACITY, capacity, 0xFFFFFFFFu, "capacity kept while busy");
  }
  wr(CMB_REG_CAPACITY, capacity_reset(edge, tb_dual), "capacity restored");
  wr(CMB_REG_MAP_SEL0, map_sel0_reset(edge, tb_dual), "map restored");
  if (tb_dual) {
    wr(CMB_REG_MAP_CH, CMB_MAP_CH_RESET_DUAL, "channel select restored");
    wr(CMB_REG_XOR_CH, CMB_XOR_RESET, "channel XOR restored");
    rd(CMB_REG_MAP_CH, CMB_MAP_CH_RESET_DUAL, 0xFFFFFFFFu, "channel select after restore");
  }
}

/* Each timing field the units see must follow its TIM register up to the top
   bit of the register's value mask */
static void check_timing_fields(void) {
  unsigned i;
  int pass;
  int r;
  for (pass = 0; pass < 2; pass++) {
    for (i = 0; i < CMB_TIM_COUNT; i++) {
      wr(CMB_REG_TIM(i), pass == 0 ? 0xFFFFFFFFu : 0u, "config timing register");
    }
    for (i = 0; i < CMB_TIM_COUNT; i++) {
      for (r = 0; r < num_regs; r++) {
        if (regs[r].addr == CMB_REG_TIM(i)) {
          char what[64];
          snprintf(what, sizeof(what), "config %s %s", regs[r].name, pass == 0 ? "ones" : "zeros");
          observe(OBS_TIM + i, pass == 0 ? regs[r].writable : 0u, what);
        }
      }
    }
  }
  for (r = 0; r < num_regs; r++) {
    if (regs[r].addr >= CMB_REG_TIM(0) && regs[r].addr < CMB_REG_TIM(CMB_TIM_COUNT)) {
      wr(regs[r].addr, regs[r].reset, "config timing register restored");
    }
  }
}

/* Timing, occupancy and POWER_TIM writes also need every bank closed and no
   refresh or exit wait, which the stand-in gives per subchannel */
static void check_timing_lock(void) {
  wr(CMB_REG_TIM_RAS, 90, "tRAS written while quiet");
  rd(CMB_REG_TIM_RAS, 90, 0xFFFFFFFFu, "tRAS after a quiet write");
  if (!tb_whole_top) {
    drive(DRV_TIMING_QUIET, 2);
    wr_err(CMB_REG_TIM_RAS, 127, "tRAS refused with a bank open on subchannel 0");
    wr_err(CMB_REG_TIM_RP, 30, "tRP refused with a bank open on subchannel 0");
    wr_err(CMB_REG_OCC1, 0x11112211u, "occupancy refused with a bank open");
    wr_err(CMB_REG_POWER_TIM, 0x00100008u, "POWER_TIM refused with a bank open");
    drive(DRV_TIMING_QUIET, 1);
    wr_err(CMB_REG_TIM_RAS, 127, "tRAS refused with a wait on subchannel 1");
    wr(CMB_REG_SR_IDLE, 0, "other registers written while not quiet");
    rd(CMB_REG_TIM_RAS, 90, 0xFFFFFFFFu, "tRAS kept after refusal");
    rd(CMB_REG_TIM_RP, CMB_TIM_RP_RESET, 0xFFFFFFFFu, "tRP kept after refusal");
    rd(CMB_REG_OCC1, CMB_OCC1_RESET, 0xFFFFFFFFu, "occupancy kept after refusal");
    rd(CMB_REG_POWER_TIM, 0, 0xFFFFFFFFu, "POWER_TIM kept after refusal");
    drive(DRV_TIMING_QUIET, tb_all_sc);
    wr(CMB_REG_TIM_RAS, 127, "tRAS accepted once the banks are closed");
    rd(CMB_REG_TIM_RAS, 127, 0xFFFFFFFFu, "tRAS after the banks closed");
    drive(DRV_SCHED_IDLE, 0);
    wr_err(CMB_REG_TIM_RAS, 90, "tRAS refused with work in a subchannel");
    drive(DRV_SCHED_IDLE, 1);
  }
  wr(CMB_REG_CTRL, CMB_CTRL_TRAFFIC_EN_MASK, "timing lock traffic on");
  wr_err(CMB_REG_TIM_RAS, 90, "tRAS refused with traffic on");
  wr_err(CMB_REG_OCC0, 0, "occupancy refused with traffic on");
  wr(CMB_REG_CTRL, 0, "timing lock traffic off");
  wr(CMB_REG_TIM_RAS, CMB_TIM_RAS_RESET, "tRAS restored");
  rd(CMB_REG_TIM_RAS, CMB_TIM_RAS_RESET, 0xFFFFFFFFu, "tRAS after restore");
}

/* The second channel's registers, unused addresses in the single-channel builds */
static int dual_only(unsigned addr) {
  return (addr == CMB_REG_PHY_DLY1) || (addr == CMB_REG_MAP_CH) || (addr == CMB_REG_XOR_CH) ||
         (addr == CMB_REG_CAP_LINES1);
}

static void check_unmapped(void) {
  static const unsigned addrs[] = {0x010u, 0x03Cu, 0x090u, 0x09Cu, 0x0ACu, 0x0B4u, 0x0B8u,
                                   0x0FCu, 0x124u, 0x12Cu, 0x148u, 0x14Cu, 0x154u, 0x168u,
                                   0x16Cu, 0x18Cu, 0x19Cu, 0x1ACu, 0x1FCu, 0x21Cu, 0x22Cu,
                                   0x7FCu, 0xA00u, 0xFFCu, 0x001u, 0x042u, 0x802u, 0x1A9u,
                                   0x0B5u, 0x14Eu};
  char what[64];
  unsigned i;
  for (i = 0; i < sizeof(addrs) / sizeof(addrs[0]); i++) {
    fw_op_t *op;
    if (tb_dual && dual_only(addrs[i])) continue;
    snprintf(what, sizeof(what), "unmapped read 0x%03x", addrs[i]);
    op = add(OP_READ, addrs[i], what);
    op->expect = 0;
    op->expect_err = 1;
    snprintf(what, sizeof(what), "unmapped write 0x%03x", addrs[i]);
    op = add(OP_WRITE, addrs[i], what);
    op->data = 0xFFFFFFFFu;
    op->expect_err = 1;
  }
  /* Neighbours keep their values */
  rd(CMB_REG_TIM_RCD, CMB_TIM_RCD_RESET, 0xFFFFFFFFu, "unmapped write left TIM_RCD");
  rd(CMB_REG_TIM_REFSBRD, CMB_TIM_REFSBRD_RESET, 0xFFFFFFFFu, "unmapped write left TIM_REFSBRD");
  rd(CMB_REG_CTRL, CMB_CTRL_RESET, 0xFFFFFFFFu, "unmapped write left CTRL");
  rd(CMB_REG_PHY_DLY, CMB_PHY_DLY_RESET, 0xFFFFFFFFu, "unmapped write left PHY_DLY");
  rd(CMB_REG_XOR_BA(1), CMB_XOR_RESET, 0xFFFFFFFFu, "unmapped write left XOR_BA1");
  rd(CMB_REG_CAP_LINES, CMB_CAP_LINES_RESET, 0xFFFFFFFFu, "unmapped write left CAP_LINES");

  /* One channel: no channel bit and no second channel's delays or caps */
  if (!tb_dual) {
    observe(OBS_CFG + CFG_CH_SEL, CMB_MAP_SEL_ZERO, "one channel keeps the zero select");
    observe(OBS_CFG + CFG_CH_XOR, 0, "one channel has no channel XOR");
    observe(OBS_CFG + CFG_RD_LAT1, 0, "one channel has no second read latency");
    observe(OBS_CFG + CFG_WR_DLY1, 0, "one channel has no second write delay");
    for (i = 4; i < 8; i++) {
      snprintf(what, sizeof(what), "one channel has no cap for port %u", i);
      observe(OBS_CFG + CFG_CAP_LINES4 + i - 4, 0, what);
    }
  }
}

static unsigned list_pattern0(unsigned i) { return (i * 0x9E3779B1u) ^ 0x5A5A0000u; }
static unsigned list_pattern1(unsigned i) { return (i * 0x85EBCA77u) ^ 0x0001A5A5u; }

/* The configuration the units see must follow the registers, including the
   top bit of every field, so all-ones and all-zeros values are written. */
static void check_config_fields(int edge) {
  unsigned ones[CFG_FIELDS] = {
      0x3Fu,  0x3Fu,  0xFFu,   0xFFFFu, 0xFFu,  1u,     1u,     0xFu,     0xFu,      0xFFFFu,
      0x3Fu,  0x3Fu,  0x7FFFFFFFu, 1u,  0x1FFu, 0x1FFu, 1u,     0x1FFu,   0x1FFu,    0x3FFu,
      0xFFFu, 0xFFu,  0xFFu,   0xFFu,   0xFFu,  1u,     0xFFFFu, 0xFFFFu, 0xFFFFFFu, 0x3Fu,
      0xFFFFu, 0u,    0u,      0u,      0u,     0u,     0u,     CMB_MAP_SEL_ZERO, 0u};
  unsigned zeros[CFG_FIELDS];
  int pass;
  int f;
  for (f = 0; f < CFG_FIELDS; f++) zeros[f] = 0;
  if (edge) {
    ones[CFG_CAP_LINES0 + 2] = 0;
    ones[CFG_CAP_LINES0 + 3] = 0;
  }
  if (tb_dual) {
    ones[CFG_CAPACITY] = CMB_CAPACITY_LINES_MASK_DUAL;
    for (f = 0; f < 4; f++) ones[CFG_CAP_LINES4 + f] = 0xFFu;
    ones[CFG_RD_LAT1] = 0x3Fu;
    ones[CFG_WR_DLY1] = 0x3Fu;
    ones[CFG_CH_SEL] = 0x1Fu;
    ones[CFG_CH_XOR] = 0x1FFFFu;
  } else {
    zeros[CFG_CH_SEL] = CMB_MAP_SEL_ZERO;
  }
  for (pass = 0; pass < 2; pass++) {
    unsigned all = pass == 0 ? 0xFFFFFFFFu : 0u;
    wr(CMB_REG_ROW_HAMMER0, all, "config ROW_HAMMER0");
    wr(CMB_REG_ROW_HAMMER1, all, "config ROW_HAMMER1");
    wr(CMB_REG_ARB_AGE, all, "config ARB_AGE");
    wr(CMB_REG_CAP_WINDOW, all, "config CAP_WINDOW");
    wr(CMB_REG_CAP_LINES, all, "config CAP_LINES");
    wr(CMB_REG_SCRUB_CTRL, all, "config SCRUB_CTRL");
    wr(CMB_REG_PD_IDLE, all, "config PD_IDLE");
    wr(CMB_REG_SR_IDLE, all, "config SR_IDLE");
    wr(CMB_REG_IRQ_ENABLE, all, "config IRQ_ENABLE");
    wr(CMB_REG_CORR_THRESH, all, "config CORR_THRESH");
    wr(CMB_REG_SCHED, all, "config SCHED");
    wr(CMB_REG_PAGE, all, "config PAGE");
    wr(CMB_REG_REFRESH, all, "config REFRESH");
    wr(CMB_REG_REF_INTERVAL, all, "config REF_INTERVAL");
    wr(CMB_REG_PHY_DLY, all, "config PHY_DLY");
    wr(CMB_REG_CAPACITY, all, "config CAPACITY");
    if (tb_dual) {
      wr(CMB_REG_CAP_LINES1, all, "config CAP_LINES1");
      wr(CMB_REG_PHY_DLY1, all, "config PHY_DLY1");
      wr(CMB_REG_MAP_CH, all, "config MAP_CH");
      wr(CMB_REG_XOR_CH, all, "config XOR_CH");
    }
    for (f = 0; f < CFG_FIELDS; f++) {
      char what[64];
      snprintf(what, sizeof(what), "config field %d %s", f, pass == 0 ? "ones" : "zeros");
      observe(OBS_CFG + f, pass == 0 ? ones[f] : zeros[f], what);
    }
  }
  wr(CMB_REG_REFRESH, 0u, "config REFRESH off");

  /* Distinct values show that neighbouring fields are not swapped */
  wr(CMB_REG_ROW_HAMMER0, 0x81230145u, "config ROW_HAMMER0 pattern");
  wr(CMB_REG_ROW_HAMMER1, 0x015500AAu, "config ROW_HAMMER1 pattern");
  wr(CMB_REG_CAP_LINES, 0x44332211u, "config CAP_LINES pattern");
  wr(CMB_REG_SCRUB_CTRL, 0xBEEF0001u, "config SCRUB_CTRL pattern");
  observe(OBS_CFG + CFG_RH_RFM_THRESH, 0x145u, "config RFM threshold");
  observe(OBS_CFG + CFG_RH_BLOCK_THRESH, 0x123u, "config blocking threshold");
  observe(OBS_CFG + CFG_RH_RFM_SAME_BANK, 1u, "config RFM same bank");
  observe(OBS_CFG + CFG_RH_REF_DEC, 0xAAu, "config REF decrement");
  observe(OBS_CFG + CFG_RH_RFM_DEC, 0x155u, "config RFM decrement");
  observe(OBS_CFG + CFG_CAP_LINES0 + 0, 0x11u, "config cap port 0");
  observe(OBS_CFG + CFG_CAP_LINES0 + 1, 0x22u, "config cap port 1");
  observe(OBS_CFG + CFG_CAP_LINES0 + 2, edge ? 0u : 0x33u, "config cap port 2");
  observe(OBS_CFG + CFG_CAP_LINES0 + 3, edge ? 0u : 0x44u, "config cap port 3");
  observe(OBS_CFG + CFG_SCRUB_ENABLE, 1u, "config scrub enable");
  observe(OBS_CFG + CFG_SCRUB_INTERVAL, 0xBEEFu, "config scrub interval");
  if (tb_dual) {
    /* Each channel's delays and each port's cap in its own field */
    wr(CMB_REG_CAP_LINES1, 0x88776655u, "config CAP_LINES1 pattern");
    wr(CMB_REG_PHY_DLY, 0x00000A05u, "config PHY_DLY pattern");
    wr(CMB_REG_PHY_DLY1, 0x00001409u, "config PHY_DLY1 pattern");
    for (f = 0; f < 4; f++) {
      char what[64];
      snprintf(what, sizeof(what), "config cap port %d", f + 4);
      observe(OBS_CFG + CFG_CAP_LINES4 + f, 0x55u + 0x11u * (unsigned)f, what);
    }
    observe(OBS_CFG + CFG_CAP_LINES0 + 3, 0x44u, "config cap port 3 beside CAP_LINES1");
    observe(OBS_CFG + CFG_RD_LAT, 0x05u, "config read latency of channel 0");
    observe(OBS_CFG + CFG_WR_DLY, 0x0Au, "config write delay of channel 0");
    observe(OBS_CFG + CFG_RD_LAT1, 0x09u, "config read latency of channel 1");
    observe(OBS_CFG + CFG_WR_DLY1, 0x14u, "config write delay of channel 1");
    rd(CMB_REG_PHY_DLY1, 0x00001409u, 0xFFFFFFFFu, "PHY_DLY1 pattern read back");
    wr(CMB_REG_CAP_LINES1, 0u, "config CAP_LINES1 off");
    wr(CMB_REG_PHY_DLY1, CMB_PHY_DLY_RESET, "config PHY_DLY1 restored");
    wr(CMB_REG_MAP_CH, CMB_MAP_CH_RESET_DUAL, "config MAP_CH restored");
  }
  wr(CMB_REG_PHY_DLY, CMB_PHY_DLY_RESET, "config PHY_DLY restored");
  wr(CMB_REG_ROW_HAMMER0, 0u, "config ROW_HAMMER0 off");
  wr(CMB_REG_ROW_HAMMER1, 0u, "config ROW_HAMMER1 off");
  wr(CMB_REG_CAP_LINES, 0u, "config CAP_LINES off");
  wr(CMB_REG_SCRUB_CTRL, 0u, "config SCRUB_CTRL off");
}

static void check_list_window(void) {
  char what[64];
  unsigned i;
  for (i = 0; i < CMB_LIST_ENTRIES; i++) {
    wr(CMB_REG_LIST_WORD0(i), list_pattern0(i), "list fill word 0");
    wr(CMB_REG_LIST_WORD1(i), list_pattern1(i), "list fill word 1");
  }
  for (i = 0; i < CMB_LIST_ENTRIES; i++) {
    snprintf(what, sizeof(what), "list entry %u word 0", i);
    rd(CMB_REG_LIST_WORD0(i), list_pattern0(i), 0xFFFFFFFFu, what);
    snprintf(what, sizeof(what), "list entry %u word 1", i);
    rd(CMB_REG_LIST_WORD1(i), list_pattern1(i) & CMB_LIST_ADDR_MASK, 0xFFFFFFFFu, what);
  }
  /* Wait states of the list window: a read and a partial write take one */
  {
    fw_op_t *op;
    op = add(OP_WRITE, CMB_REG_LIST_WORD0(7), "list full write without wait");
    op->data = list_pattern0(7);
    op->expect_waits = 0;
    op = add(OP_READ, CMB_REG_LIST_WORD0(7), "list read with one wait");
    op->expect = list_pattern0(7);
    op->expect_waits = 1;
    op = add(OP_WRITE, CMB_REG_LIST_WORD1(7), "list partial write with one wait");
    op->data = list_pattern1(7);
    op->strb = 0x3u;
    op->expect_waits = 1;
    op = add(OP_READ, CMB_REG_CTRL, "register read without wait");
    op->expect = CMB_CTRL_RESET;
    op->expect_waits = 0;
    rd(CMB_REG_LIST_WORD1(7), list_pattern1(7) & CMB_LIST_ADDR_MASK, 0xFFFFFFFFu,
       "list word 1 after partial write");
  }
  wr_strb(CMB_REG_LIST_WORD0(5), 0x00C30000u, 0x4u, "list strobe byte 2");
  rd(CMB_REG_LIST_WORD0(5), (list_pattern0(5) & 0xFF00FFFFu) | 0x00C30000u, 0xFFFFFFFFu,
     "list strobe byte 2");
  wr_strb(CMB_REG_LIST_WORD1(6), 0x00000077u, 0x1u, "list strobe word 1 byte 0");
  rd(CMB_REG_LIST_WORD1(6), ((list_pattern1(6) & 0xFFFFFF00u) | 0x77u) & CMB_LIST_ADDR_MASK,
     0xFFFFFFFFu, "list strobe word 1 byte 0");
}

static void list_entry(unsigned i, unsigned word0, unsigned addr) {
  wr(CMB_REG_LIST_WORD0(i), word0, "list program word 0");
  wr(CMB_REG_LIST_WORD1(i), addr, "list program word 1");
}

/* In the two-channel build the masks also name subchannels 2 and 3, which then see the
   commands of subchannels 0 and 1 */
static void check_list_run(void) {
  unsigned mrw = CMB_LIST_WORD0(CMB_CMD_MRW, tb_dual ? 0xFu : 3u, 0, 2, 1, 0, 2);
  unsigned mpc = CMB_LIST_WORD0(CMB_CMD_MPC, tb_dual ? 0xAu : 2u, 1, 5, 3, 0, 1);
  unsigned ref = CMB_LIST_WORD0(CMB_CMD_REFAB, tb_dual ? 0x5u : 1u, 0, 0, 0, 0, 30);
  unsigned resets = CMB_STATUS_DRAM_RESET_N_MASK | (tb_dual ? CMB_STATUS_DRAM_RESET_N1_MASK : 0u);
  unsigned sc;
  unsigned fields = CMB_LIST_OP_MASK | CMB_LIST_AP_MASK | CMB_LIST_BG_MASK | CMB_LIST_BA_MASK |
                    CMB_LIST_RANK_MASK;

  list_entry(0, CMB_LIST_WORD0(CMB_LIST_OP_DRAM_RESET_HIGH, 0, 0, 0, 0, 0, 2), 0);
  list_entry(1, CMB_LIST_WORD0(CMB_LIST_OP_DRAM_RESET_LOW, 0, 0, 0, 0, 0, 3), 0);
  list_entry(2, CMB_LIST_WORD0(CMB_LIST_OP_NOP, 0, 0, 0, 0, 0, 5), 0);
  list_entry(3, CMB_LIST_WORD0(CMB_LIST_OP_DRAM_RESET_HIGH, 0, 0, 0, 0, 0, 4), 0);
  list_entry(4, mrw, 0x0ABCDu);
  list_entry(5, mpc, 0x00123u);
  list_entry(6, ref, 0x1FFFFu);
  list_entry(7, CMB_LIST_WORD0(CMB_LIST_OP_TRAFFIC_ON, 0, 0, 0, 0, 0, 0), 0);
  list_entry(8, CMB_LIST_WORD0(CMB_LIST_OP_END, 0, 0, 0, 0, 0, 0), 0);
  list_entry(9, CMB_LIST_WORD0(CMB_LIST_OP_DRAM_RESET_LOW, 0, 0, 0, 0, 0, 0), 0);

  rd(CMB_REG_STATUS, 0,
     CMB_STATUS_LIST_BUSY_MASK | CMB_STATUS_LIST_DONE_MASK | resets | CMB_STATUS_TRAFFIC_EN_MASK,
     "list idle before start");
  wr(CMB_REG_LIST_CTRL, CMB_LIST_CTRL_START_MASK, "list start");
  rd(CMB_REG_STATUS, CMB_STATUS_LIST_BUSY_MASK,
     CMB_STATUS_LIST_BUSY_MASK | CMB_STATUS_LIST_DONE_MASK, "list busy after start");
  rd(CMB_REG_LIST_CTRL, 0, 0xFFFFFFFFu, "list control reads zero");
  wr(CMB_REG_LIST_CTRL, CMB_LIST_CTRL_START_MASK, "list start while busy");
  wr_err(CMB_REG_TIM_RCD, 40, "tRCD refused while the list runs");
  poll(CMB_REG_STATUS, CMB_STATUS_LIST_DONE_MASK, CMB_STATUS_LIST_DONE_MASK, 200, "list done");
  rd(CMB_REG_STATUS, CMB_STATUS_LIST_DONE_MASK | resets | CMB_STATUS_TRAFFIC_EN_MASK,
     CMB_STATUS_LIST_BUSY_MASK | CMB_STATUS_LIST_DONE_MASK | resets | CMB_STATUS_TRAFFIC_EN_MASK,
     "status after list");
  rd(CMB_REG_CTRL, CMB_CTRL_TRAFFIC_EN_MASK, 0xFFFFFFFFu, "traffic enabled by list");

  /* A reset entry whose mask names no subchannel drives the pin of every channel */
  observe(OBS_RESET_RISE, 2, "dram_reset_n rising edges");
  observe(OBS_RESET_FALL, 1, "dram_reset_n falling edges");
  if (tb_dual) {
    observe(OBS_RESET_RISE1, 2, "channel 1 dram_reset_n rising edges");
    observe(OBS_RESET_FALL1, 1, "channel 1 dram_reset_n falling edges");
  }
  if (!tb_whole_top) observe(OBS_CMD_OUTSIDE_HOLD, 0, "commands outside hold");
  for (sc = 0; sc < tb_subchannels; sc++) {
    char what[64];
    unsigned first = 8u * sc;
    snprintf(what, sizeof(what), "commands on subchannel %u", sc);
    observe(OBS_CMD_COUNT + sc, 2, what);
    snprintf(what, sizeof(what), "subchannel %u command 0", sc);
    observe(OBS_CMD_FIELDS + first, mrw & fields, what);
    snprintf(what, sizeof(what), "subchannel %u command 0 address", sc);
    observe(OBS_CMD_ADDR + first, 0x0ABCDu, what);
    snprintf(what, sizeof(what), "subchannel %u command 1", sc);
    observe(OBS_CMD_FIELDS + first + 1, (sc % 2 ? mpc : ref) & fields, what);
    snprintf(what, sizeof(what), "subchannel %u command 1 address", sc);
    observe(OBS_CMD_ADDR + first + 1, sc % 2 ? 0x00123u : 0x1FFFFu, what);
  }

  /* A list without END stops after entry 63 */
  {
    unsigned i;
    wr(CMB_REG_CTRL, 0, "traffic off");
    for (i = 0; i < CMB_LIST_ENTRIES; i++) {
      unsigned op = (i == CMB_LIST_ENTRIES - 1) ? CMB_LIST_OP_TRAFFIC_ON : CMB_LIST_OP_NOP;
      wr(CMB_REG_LIST_WORD0(i), CMB_LIST_WORD0(op, 0, 0, 0, 0, 0, 0), "full list word 0");
    }
    wr(CMB_REG_LIST_CTRL, CMB_LIST_CTRL_START_MASK, "full list start");
    rd(CMB_REG_STATUS, CMB_STATUS_LIST_BUSY_MASK,
       CMB_STATUS_LIST_BUSY_MASK | CMB_STATUS_LIST_DONE_MASK, "full list clears done");
    poll(CMB_REG_STATUS, CMB_STATUS_LIST_DONE_MASK, CMB_STATUS_LIST_DONE_MASK, 400,
         "full list done");
    rd(CMB_REG_CTRL, CMB_CTRL_TRAFFIC_EN_MASK, 0xFFFFFFFFu, "entry 63 ran");
    rd(CMB_REG_STATUS, resets, resets, "full list kept dram_reset_n");
  }
}

/* Subchannels 2 and 3 belong to channel 1. The log names the channel and the subchannel
   within it, the lowest subchannel wins, and the counters take all four at once. */
static void check_errors_dual(void) {
  unsigned flags = CMB_ERR_LOG0_VALID_MASK | CMB_ERR_LOG0_OVERFLOW_MASK;
  unsigned ch1 = CMB_ERR_LOG0_CH_MASK;

  wr(CMB_REG_ERR_COUNT_CORR, 0, "dual clear corrected count");
  wr(CMB_REG_ERR_COUNT_UNCORR, 0, "dual clear uncorrectable count");
  wr(CMB_REG_ERR_COUNT_POISON, 0, "dual clear poisoned count");
  wr(CMB_REG_ERR_COUNT_PHY, 0, "dual clear phy count");
  wr(CMB_REG_ERR_LOG0, 0, "dual log clear");

  event(0x8u, CMB_ERR_KIND_UNCORRECTABLE, 0, 5, 1, 0x0BEEFu, 0x44u);
  rd(CMB_REG_ERR_LOG0, log0(CMB_ERR_KIND_UNCORRECTABLE, 1, 0, 5, 1, 0x44u) | ch1, 0xFFFFFFFFu,
     "log subchannel 3 is channel 1 subchannel 1");
  rd(CMB_REG_ERR_LOG1, 0x0BEEFu, 0xFFFFFFFFu, "log subchannel 3 row");

  wr(CMB_REG_ERR_LOG0, 0, "dual log clear 2");
  event(0xCu, CMB_ERR_KIND_POISONED, 0, 3, 2, 0x00777u, 0x21u);
  rd(CMB_REG_ERR_LOG0,
     log0(CMB_ERR_KIND_POISONED, 0, 0, 3, 2, 0x21u) | ch1 | CMB_ERR_LOG0_OVERFLOW_MASK,
     0xFFFFFFFFu, "log tie of subchannels 2 and 3 goes to 2");
  rd(CMB_REG_ERR_LOG1, 0x00777u, 0xFFFFFFFFu, "log subchannel 2 row");

  wr(CMB_REG_ERR_LOG0, 0, "dual log clear 3");
  event(0xEu, CMB_ERR_KIND_CORRECTED, 3, 1, 1, 0x00101u, 0x0Fu);
  rd(CMB_REG_ERR_LOG0,
     log0(CMB_ERR_KIND_CORRECTED, 1, 3, 1, 1, 0x0Fu) | CMB_ERR_LOG0_OVERFLOW_MASK, 0xFFFFFFFFu,
     "log of three events goes to subchannel 1 on channel 0");

  wr(CMB_REG_ERR_LOG0, 0, "dual log clear 4");
  event(0x4u, CMB_ERR_KIND_PHY_PROTOCOL, 0, 0, 0, 0, 0);
  rd(CMB_REG_ERR_LOG0, log0(CMB_ERR_KIND_PHY_PROTOCOL, 0, 0, 0, 0, 0) | ch1, 0xFFFFFFFFu,
     "one event on subchannel 2 does not overflow");
  event(0x2u, CMB_ERR_KIND_CORRECTED, 1, 0, 0, 0, 0);
  rd(CMB_REG_ERR_LOG0,
     log0(CMB_ERR_KIND_PHY_PROTOCOL, 0, 0, 0, 0, 0) | ch1 | CMB_ERR_LOG0_OVERFLOW_MASK, flags | ch1,
     "later event overflows and keeps channel 1");

  wr(CMB_REG_ERR_LOG0, 0, "dual log clear 5");
  event(0xFu, CMB_ERR_KIND_UNCORRECTABLE, 0, 7, 3, 0x1FFFFu, 0x7Fu);
  rd(CMB_REG_ERR_LOG0,
     log0(CMB_ERR_KIND_UNCORRECTABLE, 0, 0, 7, 3, 0x7Fu) | CMB_ERR_LOG0_OVERFLOW_MASK, 0xFFFFFFFFu,
     "four events at once log subchannel 0");
  event(0xFu, CMB_ERR_KIND_UNCORRECTABLE, 0, 7, 3, 0x1FFFFu, 0x7Fu);

  rd(CMB_REG_ERR_COUNT_UNCORR, 9, 0xFFFFFFFFu, "uncorrectable count of all four subchannels");
  rd(CMB_REG_ERR_COUNT_POISON, 2, 0xFFFFFFFFu, "poisoned count of channel 1");
  rd(CMB_REG_ERR_COUNT_CORR, 4, 0xFFFFFFFFu, "corrected count of three subchannels and one");
  rd(CMB_REG_ERR_COUNT_PHY, 1, 0xFFFFFFFFu, "phy count of subchannel 2");
  rd(CMB_REG_ERR_STATUS,
     CMB_ERR_STATUS_CORR_MASK | CMB_ERR_STATUS_UNCORR_MASK | CMB_ERR_STATUS_POISON_MASK |
         CMB_ERR_STATUS_PHY_MASK,
     0xFFFFFFFFu, "error status from channel 1");

  wr(CMB_REG_ERR_LOG0, 0, "dual log clear 6");
  wr(CMB_REG_ERR_STATUS, 0xFu, "dual w1c all");
}

static void check_errors(void) {
  unsigned all = CMB_ERR_STATUS_CORR_MASK | CMB_ERR_STATUS_UNCORR_MASK |
                 CMB_ERR_STATUS_POISON_MASK | CMB_ERR_STATUS_PHY_MASK;

  event(1, CMB_ERR_KIND_CORRECTED, 5, 2, 1, 0x1234u, 0x55u);
  event(3, CMB_ERR_KIND_UNCORRECTABLE, 0, 6, 2, 0x1FFFFu, 0x7Fu);
  event(2, CMB_ERR_KIND_POISONED, 0, 7, 3, 0x00001u, 0x01u);
  event(1, CMB_ERR_KIND_PHY_PROTOCOL, 0, 0, 0, 0, 0);
  event(2, CMB_ERR_KIND_CORRECTED, 9, 1, 0, 0x0F0F0u, 0x2Au);

  rd(CMB_REG_ERR_STATUS, all, 0xFFFFFFFFu, "error status all kinds");
  rd(CMB_REG_ERR_COUNT_CORR, 2, 0xFFFFFFFFu, "corrected count");
  rd(CMB_REG_ERR_COUNT_UNCORR, 2, 0xFFFFFFFFu, "uncorrectable count (both subchannels)");
  rd(CMB_REG_ERR_COUNT_POISON, 1, 0xFFFFFFFFu, "poisoned count");
  rd(CMB_REG_ERR_COUNT_PHY, 1, 0xFFFFFFFFu, "phy protocol count");
  rd(CMB_REG_ERR_LOG0,
     log0(CMB_ERR_KIND_CORRECTED, 0, 5, 2, 1, 0x55u) | CMB_ERR_LOG0_OVERFLOW_MASK, 0xFFFFFFFFu,
     "log keeps first event");
  rd(CMB_REG_ERR_LOG1, 0x1234u, 0xFFFFFFFFu, "log row");

  wr(CMB_REG_ERR_STATUS, CMB_ERR_STATUS_CORR_MASK | CMB_ERR_STATUS_POISON_MASK, "w1c");
  rd(CMB_REG_ERR_STATUS, CMB_ERR_STATUS_UNCORR_MASK | CMB_ERR_STATUS_PHY_MASK, 0xFFFFFFFFu,
     "w1c leaves other bits");
  wr(CMB_REG_ERR_COUNT_UNCORR, 0x12345678u, "clear uncorrectable count");
  rd(CMB_REG_ERR_COUNT_UNCORR, 0, 0xFFFFFFFFu, "uncorrectable count cleared");
  rd(CMB_REG_ERR_COUNT_CORR, 2, 0xFFFFFFFFu, "corrected count kept");

  /* Log clear takes the next event, subchannel 0 first on a tie */
  wr(CMB_REG_ERR_LOG0, 0, "log clear");
  rd(CMB_REG_ERR_LOG0, 0, CMB_ERR_LOG0_VALID_MASK, "log cleared");
  event(3, CMB_ERR_KIND_POISONED, 0, 4, 2, 0x0AAAAu, 0x33u);
  rd(CMB_REG_ERR_LOG0,
     log0(CMB_ERR_KIND_POISONED, 0, 0, 4, 2, 0x33u) | CMB_ERR_LOG0_OVERFLOW_MASK, 0xFFFFFFFFu,
     "log tie goes to subchannel 0");
  rd(CMB_REG_ERR_LOG1, 0x0AAAAu, 0xFFFFFFFFu, "log tie row");
  wr(CMB_REG_ERR_LOG0, 0, "log clear again");
  event(2, CMB_ERR_KIND_CORRECTED, 7, 3, 3, 0x15555u, 0x12u);
  event(1, CMB_ERR_KIND_UNCORRECTABLE, 0, 1, 1, 0x1u, 0x1u);
  rd(CMB_REG_ERR_LOG0,
     log0(CMB_ERR_KIND_CORRECTED, 1, 7, 3, 3, 0x12u) | CMB_ERR_LOG0_OVERFLOW_MASK, 0xFFFFFFFFu,
     "log subchannel 1");
  rd(CMB_REG_ERR_LOG1, 0x15555u, 0xFFFFFFFFu, "log subchannel 1 row");
  rd(CMB_REG_ERR_COUNT_POISON, 3, 0xFFFFFFFFu, "poisoned count after tie");
  rd(CMB_REG_ERR_COUNT_CORR, 3, 0xFFFFFFFFu, "corrected count after log clear");
  wr(CMB_REG_ERR_LOG1, 0xFFFFFFFFu, "log row write ignored");
  rd(CMB_REG_ERR_LOG1, 0x15555u, 0xFFFFFFFFu, "log row kept");
  wr(CMB_REG_ERR_STATUS, all, "w1c all");
  rd(CMB_REG_ERR_STATUS, 0, 0xFFFFFFFFu, "error status cleared");

  /* Overflow: an event the log cannot hold */
  {
    unsigned flags = CMB_ERR_LOG0_VALID_MASK | CMB_ERR_LOG0_OVERFLOW_MASK;
    wr(CMB_REG_ERR_LOG0, 0, "overflow log clear");
    rd(CMB_REG_ERR_LOG0, 0, flags, "log empty");
    event(1, CMB_ERR_KIND_CORRECTED, 2, 1, 1, 0x00010u, 0x10u);
    rd(CMB_REG_ERR_LOG0, CMB_ERR_LOG0_VALID_MASK, flags, "one event, no overflow");
    event(2, CMB_ERR_KIND_UNCORRECTABLE, 0, 2, 2, 0x00020u, 0x20u);
    rd(CMB_REG_ERR_LOG0, log0(CMB_ERR_KIND_CORRECTED, 0, 2, 1, 1, 0x10u) | flags, 0xFFFFFFFFu,
       "second event overflows and keeps the first");
    rd(CMB_REG_ERR_LOG1, 0x00010u, 0xFFFFFFFFu, "overflow keeps the first row");
    wr(CMB_REG_ERR_LOG0, 0, "overflow cleared with the log");
    rd(CMB_REG_ERR_LOG0, 0, flags, "overflow cleared");
    event(3, CMB_ERR_KIND_PHY_PROTOCOL, 0, 0, 0, 0, 0);
    rd(CMB_REG_ERR_LOG0, log0(CMB_ERR_KIND_PHY_PROTOCOL, 0, 0, 0, 0, 0) | flags, 0xFFFFFFFFu,
       "two events at once overflow an empty log");
    wr(CMB_REG_ERR_LOG0, 0, "overflow test log clear");
    wr(CMB_REG_ERR_STATUS, all, "overflow test w1c all");
  }

  if (tb_dual) check_errors_dual();
}

/* The corrected source compares the updated counter, one cycle later */
static void corrected_event(unsigned sc_mask) {
  event(sc_mask, CMB_ERR_KIND_CORRECTED, 1, 0, 0, 0, 0);
  idle_cycles(1);
}

/* Interrupt sources, write-one-to-clear status, enables and the irq line */
static void check_interrupts(void) {
  unsigned all = CMB_IRQ_ALL_MASK;

  if (!tb_whole_top) {
    drive(DRV_DEBT0, 0);
    drive(DRV_DEBT1, 1);
    if (tb_dual) {
      drive(DRV_DEBT2, 0);
      drive(DRV_DEBT3, 1);
    }
  }
  wr(CMB_REG_REFRESH, CMB_REFRESH_RESET, "irq refresh limits at reset values");
  wr(CMB_REG_IRQ_ENABLE, 0, "irq disable all");
  wr(CMB_REG_IRQ_STATUS, all, "irq clear all");
  rd(CMB_REG_IRQ_STATUS, 0, 0xFFFFFFFFu, "irq status cleared");
  idle_cycles(2);
  observe(OBS_IRQ, 0, "irq low with nothing set");

  /* Corrected errors count against the threshold */
  wr(CMB_REG_ERR_COUNT_CORR, 0, "irq clear corrected count");
  wr(CMB_REG_CORR_THRESH, 1, "irq threshold 1");
  corrected_event(1);
  rd(CMB_REG_IRQ_STATUS, 0, all, "corrected count at threshold");
  corrected_event(2);
  rd(CMB_REG_IRQ_STATUS, CMB_IRQ_CORR_MASK, all, "corrected count above threshold");
  idle_cycles(2);
  observe(OBS_IRQ, 0, "irq stays low while disabled");
  wr(CMB_REG_IRQ_ENABLE, CMB_IRQ_CORR_MASK, "irq enable corrected");
  idle_cycles(2);
  observe(OBS_IRQ, 1, "irq follows an enabled source");
  wr(CMB_REG_IRQ_STATUS, CMB_IRQ_CORR_MASK, "irq w1c corrected");
  rd(CMB_REG_IRQ_STATUS, 0, all, "corrected cleared");
  idle_cycles(2);
  observe(OBS_IRQ, 0, "irq falls after the clear");
  corrected_event(1);
  rd(CMB_REG_IRQ_STATUS, CMB_IRQ_CORR_MASK, all, "every corrected error above threshold sets");
  wr(CMB_REG_IRQ_STATUS, CMB_IRQ_CORR_MASK, "irq w1c corrected again");
  wr(CMB_REG_CORR_THRESH, 0xFFFFFFFFu, "irq threshold max");
  rd(CMB_REG_CORR_THRESH, CMB_CORR_THRESH_MASK, 0xFFFFFFFFu, "threshold width");
  corrected_event(2);
  rd(CMB_REG_IRQ_STATUS, 0, all, "corrected below a high threshold");
  wr(CMB_REG_CORR_THRESH, 0, "irq threshold 0");
  corrected_event(1);
  rd(CMB_REG_IRQ_STATUS, CMB_IRQ_CORR_MASK, all, "threshold 0 reports every corrected error");

  /* Uncorrectable, poisoned and PHY sources */
  wr(CMB_REG_IRQ_STATUS, all, "irq clear before errors");
  event(1, CMB_ERR_KIND_UNCORRECTABLE, 0, 0, 0, 0, 0);
  rd(CMB_REG_IRQ_STATUS, CMB_IRQ_UNCORR_MASK, all, "uncorrectable source");
  event(2, CMB_ERR_KIND_POISONED, 0, 0, 0, 0, 0);
  event(1, CMB_ERR_KIND_PHY_PROTOCOL, 0, 0, 0, 0, 0);
  rd(CMB_REG_IRQ_STATUS, CMB_IRQ_UNCORR_MASK | CMB_IRQ_POISON_MASK | CMB_IRQ_PHY_MASK, all,
     "poisoned and phy sources");
  wr(CMB_REG_IRQ_STATUS, CMB_IRQ_POISON_MASK, "irq w1c poisoned only");
  rd(CMB_REG_IRQ_STATUS, CMB_IRQ_UNCORR_MASK | CMB_IRQ_PHY_MASK, 0xFFFFFFFFu,
     "w1c leaves the other sources");
  wr(CMB_REG_IRQ_STATUS, ~all, "irq write of unused bits");
  wr_strb(CMB_REG_IRQ_STATUS, all, 0xEu, "irq write without byte 0");
  rd(CMB_REG_IRQ_STATUS, CMB_IRQ_UNCORR_MASK | CMB_IRQ_PHY_MASK, 0xFFFFFFFFu,
     "writes without a set status bit clear nothing");
  wr(CMB_REG_IRQ_ENABLE, CMB_IRQ_POISON_MASK, "irq enable poisoned only");
  idle_cycles(2);
  observe(OBS_IRQ, 0, "irq ignores disabled sources");
  wr(CMB_REG_IRQ_ENABLE, CMB_IRQ_PHY_MASK, "irq enable phy");
  idle_cycles(2);
  observe(OBS_IRQ, 1, "irq from phy source");
  wr(CMB_REG_IRQ_ENABLE, 0, "irq disable again");
  idle_cycles(2);
  observe(OBS_IRQ, 0, "irq falls when disabled");
  wr(CMB_REG_IRQ_STATUS, all, "irq clear after errors");

  /* Refresh debt at its limit, only with the stand-in refresh managers */
  if (!tb_whole_top) {
    rd(CMB_REG_IRQ_STATUS, 0, all, "debt below limit");
    drive(DRV_DEBT0, 2);
    idle_cycles(1);
    drive(DRV_DEBT0, 0);
    rd(CMB_REG_IRQ_STATUS, CMB_IRQ_REF_DEBT_MASK, all, "debt at limit sets and holds");
    wr(CMB_REG_IRQ_STATUS, CMB_IRQ_REF_DEBT_MASK, "irq w1c debt");
    rd(CMB_REG_IRQ_STATUS, 0, all, "debt source cleared");
    wr(CMB_REG_REFRESH, CMB_REFRESH_RESET & ~CMB_REFRESH_POSTPONE_MASK, "postpone 0");
    idle_cycles(1);
    rd(CMB_REG_IRQ_STATUS, CMB_IRQ_REF_DEBT_MASK, all, "any debt is at a limit of 0");
    drive(DRV_DEBT1, 0);
    if (tb_dual) drive(DRV_DEBT3, 0);
    wr(CMB_REG_IRQ_STATUS, CMB_IRQ_REF_DEBT_MASK, "irq w1c debt at limit 0");
    rd(CMB_REG_IRQ_STATUS, 0, all, "no debt is not at a limit of 0");
    wr(CMB_REG_REFRESH, CMB_REFRESH_RESET, "postpone restored");
    drive(DRV_DEBT1, 1);
    if (tb_dual) drive(DRV_DEBT3, 1);
    rd(CMB_REG_IRQ_STATUS, 0, all, "debt one below limit");
    if (tb_dual) {
      drive(DRV_DEBT3, 2);
      idle_cycles(1);
      drive(DRV_DEBT3, 1);
      rd(CMB_REG_IRQ_STATUS, CMB_IRQ_REF_DEBT_MASK, all, "debt at limit on subchannel 3");
      wr(CMB_REG_IRQ_STATUS, CMB_IRQ_REF_DEBT_MASK, "irq w1c debt of subchannel 3");
      drive(DRV_DEBT2, 7);
      drive(DRV_DEBT3, 10);
      rd(CMB_REG_STATUS, (7u << CMB_STATUS_REF_DEBT2_SHIFT) | (10u << CMB_STATUS_REF_DEBT3_SHIFT),
         CMB_STATUS_REF_DEBT2_MASK | CMB_STATUS_REF_DEBT3_MASK, "debts of channel 1");
      rd(CMB_REG_IRQ_STATUS, CMB_IRQ_REF_DEBT_MASK, all, "debt above limit on subchannel 2");
      drive(DRV_DEBT2, 0);
      drive(DRV_DEBT3, 1);
      wr(CMB_REG_IRQ_STATUS, CMB_IRQ_REF_DEBT_MASK, "irq w1c debt of channel 1");
      rd(CMB_REG_IRQ_STATUS, 0, all, "channel 1 debts below limit");
    }
  }

  /* End of the command list */
  list_entry(0, CMB_LIST_WORD0(CMB_LIST_OP_END, 0, 0, 0, 0, 0, 0), 0);
  wr(CMB_REG_LIST_CTRL, CMB_LIST_CTRL_START_MASK, "irq list start");
  poll(CMB_REG_STATUS, CMB_STATUS_LIST_DONE_MASK, CMB_STATUS_LIST_DONE_MASK, 50, "irq list done");
  rd(CMB_REG_IRQ_STATUS, CMB_IRQ_LIST_DONE_MASK, all, "list end source");
  wr(CMB_REG_IRQ_ENABLE, all, "irq enable all");
  idle_cycles(2);
  observe(OBS_IRQ, 1, "irq from list end");
  wr(CMB_REG_IRQ_STATUS, all, "irq clear all at end");
  idle_cycles(2);
  observe(OBS_IRQ, 0, "irq low at end");
  wr(CMB_REG_IRQ_ENABLE, 0, "irq disable at end");
  wr(CMB_REG_ERR_STATUS, CMB_ERR_STATUS_CORR_MASK | CMB_ERR_STATUS_UNCORR_MASK |
                             CMB_ERR_STATUS_POISON_MASK | CMB_ERR_STATUS_PHY_MASK,
     "irq test error status clear");
}

static unsigned power_state(unsigned power, int pending) {
  return (power << CMB_STATUS_POWER_SHIFT) | (pending ? CMB_STATUS_SR_PENDING_MASK : 0u);
}

static void power_is(unsigned power, int pending, const char *what) {
  rd(CMB_REG_STATUS, power_state(power, pending),
     CMB_STATUS_POWER_MASK | CMB_STATUS_SR_PENDING_MASK, what);
}

static void last_cmds(unsigned prev, unsigned last, const char *what) {
  unsigned sc;
  for (sc = 0; sc < tb_subchannels; sc++) observe(OBS_LAST_CMD + sc, last, what);
  if (prev != 0) {
    for (sc = 0; sc < tb_subchannels; sc++) observe(OBS_PREV_CMD + sc, prev, what);
  }
}

/* With tXS of 814 tCK the exit holds the schedulers for 102 cycles */
#define TXS_CYCLES 102u

static void sr_exit_to_active(const char *what) {
  wr(CMB_REG_POWER_CMD, CMB_POWER_CMD_SR_EXIT_MASK, what);
  idle_cycles(TXS_CYCLES + 12u);
  power_is(CMB_POWER_ACTIVE, 0, what);
}

/* Power states with stand-ins for the ports, schedulers and refresh managers */
static void check_power(void) {
  unsigned sre = CMB_POWER_CMD_SR_ENTER_MASK;
  unsigned srx = CMB_POWER_CMD_SR_EXIT_MASK;

  drive(DRV_PORT_IDLE, 1);
  drive(DRV_SCHED_IDLE, 1);
  drive(DRV_REF_DUE, 0);
  drive(DRV_SR_OK, tb_all_sc);
  wr(CMB_REG_CTRL, CMB_CTRL_TRAFFIC_EN_MASK, "power traffic on");
  power_is(CMB_POWER_ACTIVE, 0, "power active at start");
  idle_cycles(50);
  power_is(CMB_POWER_ACTIVE, 0, "timers off after reset");

  /* Commands refused while active */
  wr_err(CMB_REG_POWER_CMD, srx, "SR_EXIT refused with nothing to leave");
  wr_err(CMB_REG_POWER_CMD, sre | srx, "both commands refused");
  wr(CMB_REG_POWER_CMD, 0, "empty command accepted");
  power_is(CMB_POWER_ACTIVE, 0, "refused commands had no effect");

  /* Power-down after the idle time, left on work */
  wr(CMB_REG_PD_IDLE, 20, "PD_IDLE 20");
  idle_cycles(40);
  power_is(CMB_POWER_POWER_DOWN, 0, "power-down after idle time");
  last_cmds(0, CMB_CMD_PDE, "PDE to both subchannels");
  observe(OBS_HOLD, 1, "schedulers held in power-down");
  observe(OBS_SCRUB_PAUSE, 1, "scrub paused in power-down");
  observe(OBS_FREEZE, 0, "refresh runs in power-down");
  drive(DRV_PORT_IDLE, 0);
  idle_cycles(12);
  power_is(CMB_POWER_ACTIVE, 0, "work wakes power-down");
  last_cmds(CMB_CMD_PDE, CMB_CMD_PDX, "PDX to both subchannels");
  observe(OBS_HOLD, 0, "schedulers free after tXP");
  observe(OBS_SCRUB_PAUSE, 0, "scrub runs after tXP");
  drive(DRV_PORT_IDLE, 1);
  idle_cycles(10);
  power_is(CMB_POWER_ACTIVE, 0, "port work restarted the count");
  idle_cycles(20);
  power_is(CMB_POWER_POWER_DOWN, 0, "power-down again");

  /* A refresh falling due wakes it, and the kept count sends it back */
  drive(DRV_REF_DUE, 2);
  idle_cycles(12);
  power_is(CMB_POWER_ACTIVE, 0, "refresh due wakes power-down");
  idle_cycles(30);
  power_is(CMB_POWER_ACTIVE, 0, "no power-down while a refresh is owed");
  drive(DRV_REF_DUE, 0);
  idle_cycles(6);
  power_is(CMB_POWER_POWER_DOWN, 0, "power-down at once after the refresh");

  /* Scheduler work alone wakes it and pauses the count */
  drive(DRV_SCHED_IDLE, 0);
  idle_cycles(12);
  power_is(CMB_POWER_ACTIVE, 0, "scheduler work wakes power-down");
  drive(DRV_SCHED_IDLE, 1);
  idle_cycles(6);
  power_is(CMB_POWER_POWER_DOWN, 0, "scheduler work paused the count");

  /* PD_IDLE written to zero leaves power-down */
  wr(CMB_REG_PD_IDLE, 0, "PD_IDLE 0");
  idle_cycles(12);
  power_is(CMB_POWER_ACTIVE, 0, "PD_IDLE 0 leaves power-down");
  idle_cycles(40);
  power_is(CMB_POWER_ACTIVE, 0, "no power-down with PD_IDLE 0");

  /* A list started in power-down runs after the exit */
  wr(CMB_REG_PD_IDLE, 20, "PD_IDLE 20 again");
  idle_cycles(40);
  power_is(CMB_POWER_POWER_DOWN, 0, "power-down before list start");
  list_entry(0, CMB_LIST_WORD0(CMB_CMD_MPC, tb_all_sc, 0, 0, 0, 0, 0), 0x00045u);
  list_entry(1, CMB_LIST_WORD0(CMB_LIST_OP_END, 0, 0, 0, 0, 0, 0), 0);
  wr(CMB_REG_LIST_CTRL, CMB_LIST_CTRL_START_MASK, "list start in power-down");
  poll(CMB_REG_STATUS, CMB_STATUS_LIST_DONE_MASK, CMB_STATUS_LIST_DONE_MASK, 50,
       "list done after power-down exit");
  last_cmds(CMB_CMD_PDX, CMB_CMD_MPC, "list command after PDX");
  wr(CMB_REG_PD_IDLE, 0, "PD_IDLE off");
  idle_cycles(12);
  power_is(CMB_POWER_ACTIVE, 0, "active before self-refresh tests");

  /* Self-refresh by command, left by command after tXS */
  wr(CMB_REG_POWER_CMD, sre, "SR_ENTER accepted");
  idle_cycles(20);
  power_is(CMB_POWER_SELF_REFRESH, 0, "in self-refresh");
  last_cmds(CMB_CMD_PREA, CMB_CMD_SRE, "PREA then SRE");
  observe(OBS_FREEZE, 1, "refresh frozen in self-refresh");
  observe(OBS_HOLD, 1, "schedulers held in self-refresh");
  observe(OBS_SCRUB_PAUSE, 1, "scrub paused in self-refresh");
  wr_err(CMB_REG_LIST_CTRL, CMB_LIST_CTRL_START_MASK, "list start refused in self-refresh");
  wr(CMB_REG_POWER_CMD, sre, "SR_ENTER in self-refresh has no effect");
  idle_cycles(50);
  power_is(CMB_POWER_SELF_REFRESH, 0, "self-refresh held while idle");
  wr(CMB_REG_POWER_CMD, srx, "SR_EXIT accepted");
  power_is(CMB_POWER_EXITING, 0, "exiting");
  observe(OBS_FREEZE, 1, "refresh frozen until tXS");
  wr_err(CMB_REG_POWER_CMD, sre, "SR_ENTER refused while exiting");
  wr_err(CMB_REG_LIST_CTRL, CMB_LIST_CTRL_START_MASK, "list start refused while exiting");
  wr_err(CMB_REG_POWER_CMD, srx, "SR_EXIT refused while exiting");
  idle_cycles(TXS_CYCLES - 20u);
  power_is(CMB_POWER_EXITING, 0, "still exiting before tXS");
  idle_cycles(30);
  power_is(CMB_POWER_ACTIVE, 0, "active after tXS");
  last_cmds(CMB_CMD_SRE, CMB_CMD_SRX, "SRX to both subchannels");
  observe(OBS_FREEZE, 0, "refresh runs after tXS");
  observe(OBS_HOLD, 0, "schedulers free after tXS");
  observe(OBS_SCRUB_PAUSE, 0, "scrub runs after tXS");

  /* SR_ENTER in power-down leaves it first */
  wr(CMB_REG_PD_IDLE, 20, "PD_IDLE 20 before SR_ENTER");
  idle_cycles(40);
  power_is(CMB_POWER_POWER_DOWN, 0, "power-down before SR_ENTER");
  wr(CMB_REG_POWER_CMD, sre, "SR_ENTER in power-down");
  idle_cycles(30);
  power_is(CMB_POWER_SELF_REFRESH, 0, "self-refresh from power-down");
  last_cmds(CMB_CMD_PREA, CMB_CMD_SRE, "PREA and SRE after PDX");

  /* Work wakes self-refresh */
  drive(DRV_PORT_IDLE, 0);
  idle_cycles(4);
  power_is(CMB_POWER_EXITING, 0, "work wakes self-refresh");
  idle_cycles(TXS_CYCLES + 10u);
  power_is(CMB_POWER_ACTIVE, 0, "active after wake by work");
  last_cmds(CMB_CMD_SRE, CMB_CMD_SRX, "SRX on work");
  drive(DRV_PORT_IDLE, 1);
  wr(CMB_REG_PD_IDLE, 0, "PD_IDLE off again");

  /* Entry waits until the refresh debt allows it */
  drive(DRV_SR_OK, 1);
  wr(CMB_REG_POWER_CMD, sre, "SR_ENTER at the debt limit");
  idle_cycles(10);
  power_is(CMB_POWER_ACTIVE, 1, "request pending at the debt limit");
  observe(OBS_HOLD, 0, "schedulers free while pending");
  wr_err(CMB_REG_LIST_CTRL, CMB_LIST_CTRL_START_MASK, "list start refused while pending");
  drive(DRV_SR_OK, tb_all_sc);
  idle_cycles(20);
  power_is(CMB_POWER_SELF_REFRESH, 0, "entry once the debt allows");
  sr_exit_to_active("leave after debt wait");

  /* SR_EXIT cancels a pending request */
  drive(DRV_SR_OK, 0);
  wr(CMB_REG_POWER_CMD, sre, "SR_ENTER to cancel");
  power_is(CMB_POWER_ACTIVE, 1, "pending before cancel");
  wr(CMB_REG_POWER_CMD, srx, "SR_EXIT cancels");
  power_is(CMB_POWER_ACTIVE, 0, "request cancelled");
  drive(DRV_SR_OK, tb_all_sc);
  idle_cycles(20);
  power_is(CMB_POWER_ACTIVE, 0, "no entry after cancel");

  /* A command request waits for the schedulers to empty */
  drive(DRV_SCHED_IDLE, 0);
  wr(CMB_REG_POWER_CMD, sre, "SR_ENTER with work queued");
  idle_cycles(20);
  power_is(CMB_POWER_ACTIVE, 1, "pending while work is queued");
  drive(DRV_SCHED_IDLE, 1);
  idle_cycles(20);
  power_is(CMB_POWER_SELF_REFRESH, 0, "entry once idle");
  sr_exit_to_active("leave after idle wait");

  /* The debt reaches its limit while the banks close: no SRE, request kept */
  wr(CMB_REG_POWER_CMD, sre, "SR_ENTER before the debt rises");
  idle_cycles(2);
  drive(DRV_SR_OK, 2);
  idle_cycles(20);
  power_is(CMB_POWER_ACTIVE, 1, "entry abandoned after PREA, request kept");
  observe(OBS_LAST_CMD + 0, CMB_CMD_PREA, "PREA without SRE");
  observe(OBS_HOLD, 0, "schedulers released after abandoned entry");
  drive(DRV_SR_OK, tb_all_sc);
  idle_cycles(20);
  power_is(CMB_POWER_SELF_REFRESH, 0, "entry on the second try");
  last_cmds(CMB_CMD_PREA, CMB_CMD_SRE, "second PREA then SRE");
  sr_exit_to_active("leave after second try");

  /* Timer self-refresh through power-down, left on work, and entered again */
  wr(CMB_REG_PD_IDLE, 20, "PD_IDLE 20 for the timer");
  wr(CMB_REG_SR_IDLE, 60, "SR_IDLE 60");
  idle_cycles(100);
  power_is(CMB_POWER_SELF_REFRESH, 0, "timer self-refresh after power-down");
  last_cmds(CMB_CMD_PREA, CMB_CMD_SRE, "timer entry commands");
  drive(DRV_PORT_IDLE, 0);
  idle_cycles(TXS_CYCLES + 12u);
  power_is(CMB_POWER_ACTIVE, 0, "timer self-refresh left on work");
  drive(DRV_PORT_IDLE, 1);
  idle_cycles(40);
  power_is(CMB_POWER_POWER_DOWN, 0, "power-down first after the exit");
  idle_cycles(50);
  power_is(CMB_POWER_SELF_REFRESH, 0, "timer self-refresh again");
  wr(CMB_REG_PD_IDLE, 0, "PD_IDLE off after timer");
  wr(CMB_REG_SR_IDLE, 0, "SR_IDLE off");
  sr_exit_to_active("command leaves timer self-refresh");
  idle_cycles(100);
  power_is(CMB_POWER_ACTIVE, 0, "no entry with both timers off");

  /* A timer request lapses when work arrives */
  drive(DRV_SR_OK, 1);
  wr(CMB_REG_SR_IDLE, 30, "SR_IDLE 30 with the debt at its limit");
  idle_cycles(40);
  power_is(CMB_POWER_ACTIVE, 1, "timer request pending");
  drive(DRV_PORT_IDLE, 0);
  idle_cycles(2);
  power_is(CMB_POWER_ACTIVE, 0, "timer request dropped on work");
  wr(CMB_REG_SR_IDLE, 0, "SR_IDLE off after drop");
  drive(DRV_PORT_IDLE, 1);
  drive(DRV_SR_OK, tb_all_sc);

  /* Commands refused while the list runs and while the DRAM is in reset */
  list_entry(0, CMB_LIST_WORD0(CMB_LIST_OP_NOP, 0, 0, 0, 0, 0, 40), 0);
  list_entry(1, CMB_LIST_WORD0(CMB_LIST_OP_DRAM_RESET_LOW, 0, 0, 0, 0, 0, 0), 0);
  list_entry(2, CMB_LIST_WORD0(CMB_LIST_OP_END, 0, 0, 0, 0, 0, 0), 0);
  wr(CMB_REG_LIST_CTRL, CMB_LIST_CTRL_START_MASK, "power list start");
  wr_err(CMB_REG_POWER_CMD, sre, "SR_ENTER refused while the list runs");
  poll(CMB_REG_STATUS, CMB_STATUS_LIST_DONE_MASK, CMB_STATUS_LIST_DONE_MASK, 50,
       "power list done");
  wr_err(CMB_REG_POWER_CMD, sre, "SR_ENTER refused with dram_reset_n low");
  list_entry(0, CMB_LIST_WORD0(CMB_LIST_OP_DRAM_RESET_HIGH, 0, 0, 0, 0, 0, 0), 0);
  list_entry(1, CMB_LIST_WORD0(CMB_LIST_OP_END, 0, 0, 0, 0, 0, 0), 0);
  wr(CMB_REG_LIST_CTRL, CMB_LIST_CTRL_START_MASK, "power list release reset");
  poll(CMB_REG_STATUS, CMB_STATUS_LIST_DONE_MASK, CMB_STATUS_LIST_DONE_MASK, 50,
       "power list release done");
  power_is(CMB_POWER_ACTIVE, 0, "active after power tests");

  drive(DRV_DEBT0, TB_DEBT0);
  drive(DRV_DEBT1, TB_DEBT1);
  if (tb_dual) {
    drive(DRV_DEBT2, TB_DEBT2);
    drive(DRV_DEBT3, TB_DEBT3);
  }
}

/* A list start and the self-refresh timer in the same cycle. The sweep moves
   the timer across the start, so one step has both in one cycle. The start
   must win, or be refused when the request came first, and the checker's
   assertions see that no request is pending and no power command goes while
   the list runs. */
static void check_timer_against_start(void) {
  unsigned k;

  list_entry(0, CMB_LIST_WORD0(CMB_LIST_OP_NOP, 0, 0, 0, 0, 0, 30), 0);
  list_entry(1, CMB_LIST_WORD0(CMB_LIST_OP_END, 0, 0, 0, 0, 0, 0), 0);
  for (k = 1; k <= 10; k++) {
    wr(CMB_REG_CTRL, 0, "sweep traffic off");
    wr(CMB_REG_SR_IDLE, k, "sweep SR_IDLE");
    wr(CMB_REG_CTRL, CMB_CTRL_TRAFFIC_EN_MASK, "sweep traffic on");
    wr_any(CMB_REG_LIST_CTRL, CMB_LIST_CTRL_START_MASK, "sweep list start");
    idle_cycles(80);
    wr(CMB_REG_SR_IDLE, 0, "sweep SR_IDLE off");
    idle_cycles(20);
    wr_any(CMB_REG_POWER_CMD, CMB_POWER_CMD_SR_EXIT_MASK, "sweep SR_EXIT");
    idle_cycles(TXS_CYCLES + 12u);
    rd(CMB_REG_STATUS, power_state(CMB_POWER_ACTIVE, 0),
       CMB_STATUS_POWER_MASK | CMB_STATUS_SR_PENDING_MASK | CMB_STATUS_LIST_BUSY_MASK,
       "sweep back to active");
  }
}

/* The whole controller, idle, with refresh off */
static void check_power_top(void) {
  unsigned sre = CMB_POWER_CMD_SR_ENTER_MASK;
  unsigned srx = CMB_POWER_CMD_SR_EXIT_MASK;

  wr(CMB_REG_CTRL, CMB_CTRL_TRAFFIC_EN_MASK, "top traffic on");
  wr_err(CMB_REG_POWER_CMD, srx, "top SR_EXIT refused when active");
  wr(CMB_REG_PD_IDLE, 20, "top PD_IDLE 20");
  idle_cycles(60);
  power_is(CMB_POWER_POWER_DOWN, 0, "top power-down after idle time");
  last_cmds(0, CMB_CMD_PDE, "top PDE");
  wr(CMB_REG_POWER_CMD, sre, "top SR_ENTER in power-down");
  idle_cycles(40);
  power_is(CMB_POWER_SELF_REFRESH, 0, "top self-refresh");
  last_cmds(CMB_CMD_PREA, CMB_CMD_SRE, "top PREA then SRE");
  observe(OBS_FREEZE, 1, "top refresh frozen");
  wr(CMB_REG_PD_IDLE, 0, "top PD_IDLE off");
  sr_exit_to_active("top SR_EXIT");
  last_cmds(CMB_CMD_SRE, CMB_CMD_SRX, "top SRX");
  observe(OBS_FREEZE, 0, "top refresh runs again");
}

/* ---------------------------------------------------------------------------
   DPI interface to the testbench
   --------------------------------------------------------------------------- */

/* The simulator build compiles this file as C++ */
#ifdef __cplusplus
extern "C" {
#endif
void fw_init(int edge, int channels, int whole_top);
int fw_next(int *kind, int *addr, int *data, int *strb, int *arg, int *expect, int *mask);
void fw_result(int rdata, int slverr, int waits);
int fw_report(void);
#ifdef __cplusplus
}
#endif

void fw_init(int edge, int channels, int whole_top) {
  num_ops = 0;
  next_op = 0;
  passed = 0;
  failed = 0;
  tb_dual = channels > 1;
  tb_subchannels = 2u * (unsigned)channels;
  tb_all_sc = (1u << tb_subchannels) - 1u;
  build_reg_table(edge, tb_dual);
  tb_whole_top = whole_top;
  tb_debt0 = whole_top ? 0 : TB_DEBT0;
  tb_debt1 = whole_top ? 0 : TB_DEBT1;
  tb_debt2 = (whole_top || !tb_dual) ? 0 : TB_DEBT2;
  tb_debt3 = (whole_top || !tb_dual) ? 0 : TB_DEBT3;

  /* Reset values, including the first access after reset */
  add(OP_RESET, CMB_REG_ID, "first access after reset")->expect = id_reset(edge, tb_dual);
  check_reset_values("power-on");
  check_read_write();
  if (!tb_whole_top) check_config_fields(edge);
  if (!tb_whole_top) check_timing_fields();
  check_map_lock(edge);
  check_timing_lock();
  check_unmapped();
  check_list_window();
  check_list_run();
  check_errors();
  check_interrupts();
  if (tb_whole_top) {
    check_power_top();
  } else {
    check_power();
  }
  check_timer_against_start();

  /* A second reset brings every register back */
  add(OP_RESET, CMB_REG_ID, "first access after second reset")->expect = id_reset(edge, tb_dual);
  check_reset_values("second");
  rd(CMB_REG_LIST_WORD1(4), 0x0ABCDu, 0xFFFFFFFFu, "list contents kept through reset");
}

/* Hands the next operation to the testbench, 0 when the program is over */
int fw_next(int *kind, int *addr, int *data, int *strb, int *arg, int *expect, int *mask) {
  fw_op_t *op;
  if (next_op >= num_ops) return 0;
  op = &ops[next_op];
  *kind = op->kind;
  *addr = (int)op->addr;
  *data = (int)op->data;
  *strb = (int)op->strb;
  *arg = (int)op->arg;
  *expect = (int)op->expect;
  *mask = (int)op->mask;
  return 1;
}

static void check(int ok, const fw_op_t *op, unsigned got) {
  if (ok) {
    passed++;
  } else {
    failed++;
    printf("FAIL %s: addr 0x%03x got 0x%08x expected 0x%08x (mask 0x%08x, pslverr %d)\n",
           op->what, op->addr, got, op->expect, op->mask, op->expect_err);
  }
}

/* Result of the current operation: read data, PSLVERR and wait states */
void fw_result(int rdata, int slverr, int waits) {
  const fw_op_t *op = &ops[next_op++];
  unsigned got = (unsigned)rdata;
  switch (op->kind) {
    case OP_WRITE:
      check(((op->expect_err < 0) || (slverr == op->expect_err)) &&
                ((op->expect_waits < 0) || (waits == op->expect_waits)),
            op, got);
      break;
    case OP_READ:
    case OP_POLL:
      check(((got & op->mask) == op->expect) && (slverr == op->expect_err) &&
                ((op->expect_waits < 0) || (waits == op->expect_waits)),
            op, got);
      break;
    case OP_OBSERVE:
      check(got == op->expect, op, got);
      break;
    case OP_RESET:
      /* The first transfer after reset completes without a wait state */
      check((got == op->expect) && (slverr == 0) && (waits == 0), op, got);
      break;
    default:
      break;
  }
}

int fw_report(void) {
  printf("regs: %d passed, %d failed\n", passed, failed);
  return failed;
}
