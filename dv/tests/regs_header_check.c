#include <stdio.h>

#include "dcb_regs.h"

void hw_reset(void);
void hw_cycle(void);
unsigned hw_read(unsigned addr, int *err, int *pop);
int hw_write(unsigned addr, unsigned data);
void hw_status(int link_up, int draining, int quiesced, int flush);
void hw_occupancy(unsigned outbound, unsigned inbound, unsigned compack, unsigned snoop);
void hw_log_head(int valid, unsigned count, unsigned cause, unsigned cls, unsigned opcode,
                 unsigned tag, unsigned gen, unsigned flit);
void hw_record(unsigned cause, int lost);
void hw_log_lost(unsigned count);
int hw_overflow_cleared(void);
void hw_messages(int rx, unsigned cls, unsigned count);
int hw_irq(void);

/* the harness is built at the top of the parameter ranges, so every field bit can be set */
#ifndef SPEC_TRACKER_DEPTH
#define SPEC_TRACKER_DEPTH 256u
#endif
#ifndef SPEC_PA_WIDTH
#define SPEC_PA_WIDTH 52u
#endif
#ifndef SPEC_FILTER_SETS
#define SPEC_FILTER_SETS 4096u
#endif
#define SPEC_COMPACK_DEPTH 32u
#define SPEC_SNOOP_DEPTH   32u

struct reg {
  const char *name;
  unsigned addr;
  unsigned reset;
  unsigned rw_mask;
};

static const struct reg fixed_regs[] = {
    {"CTRL", DCB_CTRL, DCB_CTRL_RESET, DCB_CTRL_LINK_EN_MASK | DCB_CTRL_QUIESCE_MASK},
    {"TIMEOUT", DCB_TIMEOUT, DCB_TIMEOUT_RESET,
     DCB_TIMEOUT_TICK_PERIOD_MASK | DCB_TIMEOUT_TICK_COUNT_MASK},
    {"POOL_LOCAL", DCB_POOL_LOCAL, DCB_POOL_LOCAL_RESET,
     DCB_POOL_CLASS_REQ_MASK | DCB_POOL_CLASS_SNP_MASK | DCB_POOL_CLASS_RSP_MASK},
    {"POOL_FAR_CLASS", DCB_POOL_FAR_CLASS, DCB_POOL_FAR_CLASS_RESET,
     DCB_POOL_CLASS_REQ_MASK | DCB_POOL_CLASS_SNP_MASK | DCB_POOL_CLASS_RSP_MASK},
    {"POOL_FAR_SHARED", DCB_POOL_FAR_SHARED, DCB_POOL_FAR_SHARED_RESET,
     DCB_POOL_FAR_SHARED_SHARED_MASK | DCB_POOL_FAR_SHARED_DAT_MASK},
    {"STATUS", DCB_STATUS, DCB_STATUS_RESET, 0u},
    {"OCC_TRACKER", DCB_OCC_TRACKER, DCB_OCC_TRACKER_RESET, 0u},
    {"OCC_TABLE", DCB_OCC_TABLE, DCB_OCC_TABLE_RESET, 0u},
    {"PARAM_TRACKER", DCB_PARAM_TRACKER,
     DCB_FIELD_PREP(DCB_PARAM_TRACKER_TRACKER_DEPTH, SPEC_TRACKER_DEPTH) |
         DCB_FIELD_PREP(DCB_PARAM_TRACKER_PA_WIDTH, SPEC_PA_WIDTH),
     0u},
    {"PARAM_FILTER", DCB_PARAM_FILTER, DCB_FIELD_PREP(DCB_PARAM_FILTER_FILTER_SETS, SPEC_FILTER_SETS),
     0u},
    {"ERR_LOG_STATUS", DCB_ERR_LOG_STATUS, DCB_ERR_LOG_STATUS_RESET, 0u},
    {"ERR_LOG_HEAD0", DCB_ERR_LOG_HEAD0, DCB_ERR_LOG_HEAD0_RESET, 0u},
    {"ERR_LOG_HEAD1", DCB_ERR_LOG_HEAD1, DCB_ERR_LOG_HEAD1_RESET, 0u},
    {"IRQ_STATUS", DCB_IRQ_STATUS, DCB_IRQ_STATUS_RESET, 0u},
    {"IRQ_MASK", DCB_IRQ_MASK, DCB_IRQ_MASK_RESET,
     DCB_IRQ_ERROR_MASK | DCB_IRQ_OVERFLOW_MASK | DCB_IRQ_LINK_DOWN_MASK | DCB_IRQ_QUIESCED_MASK |
         DCB_IRQ_LINK_UP_MASK},
};

#define NUM_FIXED (sizeof(fixed_regs) / sizeof(fixed_regs[0]))

struct field {
  const char *name;
  unsigned addr;
  unsigned shift;
  unsigned mask;
  int writable;
};

#define FIELD(reg, name, writable) {#name, reg, name##_SHIFT, name##_MASK, writable}

static const struct field fields[] = {
    FIELD(DCB_CTRL, DCB_CTRL_LINK_EN, 1),
    FIELD(DCB_CTRL, DCB_CTRL_QUIESCE, 1),
    FIELD(DCB_TIMEOUT, DCB_TIMEOUT_TICK_PERIOD, 1),
    FIELD(DCB_TIMEOUT, DCB_TIMEOUT_TICK_COUNT, 1),
    FIELD(DCB_POOL_LOCAL, DCB_POOL_CLASS_REQ, 1),
    FIELD(DCB_POOL_LOCAL, DCB_POOL_CLASS_SNP, 1),
    FIELD(DCB_POOL_LOCAL, DCB_POOL_CLASS_RSP, 1),
    FIELD(DCB_POOL_FAR_CLASS, DCB_POOL_CLASS_REQ, 1),
    FIELD(DCB_POOL_FAR_CLASS, DCB_POOL_CLASS_SNP, 1),
    FIELD(DCB_POOL_FAR_CLASS, DCB_POOL_CLASS_RSP, 1),
    FIELD(DCB_POOL_FAR_SHARED, DCB_POOL_FAR_SHARED_SHARED, 1),
    FIELD(DCB_POOL_FAR_SHARED, DCB_POOL_FAR_SHARED_DAT, 1),
    FIELD(DCB_IRQ_MASK, DCB_IRQ_ERROR, 1),
    FIELD(DCB_IRQ_MASK, DCB_IRQ_OVERFLOW, 1),
    FIELD(DCB_IRQ_MASK, DCB_IRQ_LINK_DOWN, 1),
    FIELD(DCB_IRQ_MASK, DCB_IRQ_QUIESCED, 1),
    FIELD(DCB_IRQ_MASK, DCB_IRQ_LINK_UP, 1),
    FIELD(DCB_STATUS, DCB_STATUS_LINK_UP, 0),
    FIELD(DCB_STATUS, DCB_STATUS_DRAINING, 0),
    FIELD(DCB_STATUS, DCB_STATUS_QUIESCED, 0),
    FIELD(DCB_STATUS, DCB_STATUS_FLUSH, 0),
    FIELD(DCB_OCC_TRACKER, DCB_OCC_TRACKER_OUTBOUND, 0),
    FIELD(DCB_OCC_TRACKER, DCB_OCC_TRACKER_INBOUND, 0),
    FIELD(DCB_OCC_TABLE, DCB_OCC_TABLE_COMPACK, 0),
    FIELD(DCB_OCC_TABLE, DCB_OCC_TABLE_SNOOP, 0),
    FIELD(DCB_PARAM_TRACKER, DCB_PARAM_TRACKER_TRACKER_DEPTH, 0),
    FIELD(DCB_PARAM_TRACKER, DCB_PARAM_TRACKER_PA_WIDTH, 0),
    FIELD(DCB_PARAM_FILTER, DCB_PARAM_FILTER_FILTER_SETS, 0),
    FIELD(DCB_ERR_LOG_STATUS, DCB_ERR_LOG_STATUS_COUNT, 0),
    FIELD(DCB_ERR_LOG_STATUS, DCB_ERR_LOG_STATUS_OVERFLOW, 0),
    FIELD(DCB_ERR_LOG_HEAD0, DCB_ERR_LOG_HEAD0_CAUSE, 0),
    FIELD(DCB_ERR_LOG_HEAD0, DCB_ERR_LOG_HEAD0_CLASS, 0),
    FIELD(DCB_ERR_LOG_HEAD0, DCB_ERR_LOG_HEAD0_OPCODE, 0),
    FIELD(DCB_ERR_LOG_HEAD0, DCB_ERR_LOG_HEAD0_VALID, 0),
    FIELD(DCB_ERR_LOG_HEAD1, DCB_ERR_LOG_HEAD1_TAG, 0),
    FIELD(DCB_ERR_LOG_HEAD1, DCB_ERR_LOG_HEAD1_GEN, 0),
    FIELD(DCB_ERR_LOG_HEAD1, DCB_ERR_LOG_HEAD1_FLIT, 0),
    FIELD(DCB_ERR_COUNT(1), DCB_ERR_COUNT_COUNT, 0),
    FIELD(DCB_TX_COUNT(0), DCB_MSG_COUNT_COUNT, 0),
};

#define NUM_FIELDS (sizeof(fields) / sizeof(fields[0]))
#define IRQ_ALL                                                                        \
  (DCB_IRQ_ERROR_MASK | DCB_IRQ_OVERFLOW_MASK | DCB_IRQ_LINK_DOWN_MASK |               \
   DCB_IRQ_QUIESCED_MASK | DCB_IRQ_LINK_UP_MASK)

static int failures;

static void expect(int ok, const char *what, unsigned addr, unsigned got, unsigned want) {
  if (!ok) {
    printf("FAIL %s at %03x: read %08x, header gives %08x\n", what, addr, got, want);
    failures++;
  }
}

static void expect_read(const char *what, unsigned addr, unsigned want) {
  int err;
  unsigned got = hw_read(addr, &err, 0);
  expect(!err, what, addr, err, 0);
  expect(got == want, what, addr, got, want);
}

static int header_maps(unsigned addr) {
  unsigned i;
  for (i = 0; i < NUM_FIXED; i++)
    if (fixed_regs[i].addr == addr) return 1;
  for (i = DCB_ERR_COUNT_FIRST; i <= DCB_ERR_COUNT_LAST; i++)
    if (DCB_ERR_COUNT(i) == addr) return 1;
  for (i = 0; i < DCB_NUM_CLASSES; i++)
    if (DCB_TX_COUNT(i) == addr || DCB_RX_COUNT(i) == addr) return 1;
  return 0;
}

/* every word address answers without error exactly when the header names it */
static void check_map(void) {
  unsigned addr;
  for (addr = 0; addr < 0x1000u; addr += 4u) {
    int err;
    hw_read(addr, &err, 0);
    expect(err == !header_maps(addr), "address map", addr, err, !header_maps(addr));
    if (header_maps(addr)) {
      unsigned offset;
      for (offset = 1; offset < 4u; offset++) {
        hw_read(addr + offset, &err, 0);
        expect(err == 1, "unaligned access", addr + offset, err, 1);
      }
    }
  }
}

static void check_reset(void) {
  unsigned i;
  for (i = 0; i < NUM_FIXED; i++) expect_read(fixed_regs[i].name, fixed_regs[i].addr, fixed_regs[i].reset);
  for (i = DCB_ERR_COUNT_FIRST; i <= DCB_ERR_COUNT_LAST; i++)
    expect_read("ERR_COUNT reset", DCB_ERR_COUNT(i), DCB_ERR_COUNT_RESET);
  for (i = 0; i < DCB_NUM_CLASSES; i++) {
    expect_read("TX_COUNT reset", DCB_TX_COUNT(i), DCB_MSG_COUNT_RESET);
    expect_read("RX_COUNT reset", DCB_RX_COUNT(i), DCB_MSG_COUNT_RESET);
  }
}

/* RW fields hold exactly their bits, other registers ignore writes */
static void check_writable(void) {
  unsigned i;
  for (i = 0; i < NUM_FIXED; i++) {
    const struct reg *r = &fixed_regs[i];
    int err = hw_write(r->addr, 0xFFFFFFFFu);
    expect(!err, "write error", r->addr, err, 0);
    if (r->rw_mask == 0u) {
      if (r->addr != DCB_IRQ_STATUS && r->addr != DCB_ERR_LOG_STATUS)
        expect_read("read-only register after write", r->addr, r->reset);
      continue;
    }
    expect_read("RW field bits", r->addr, r->rw_mask);
    hw_write(r->addr, 0u);
    expect_read("RW fields cleared", r->addr, 0u);
    hw_write(r->addr, r->reset);
    expect_read("RW restored", r->addr, r->reset);
  }
}

/* each mask is one run of bits starting at its shift, and a RW field takes a 1 at its shift */
static void check_fields(void) {
  unsigned i;
  for (i = 0; i < NUM_FIELDS; i++) {
    const struct field *f = &fields[i];
    unsigned run = f->mask >> f->shift;
    int aligned = (run & 1u) && ((run & (run + 1u)) == 0u) && ((run << f->shift) == f->mask);
    expect(aligned, f->name, f->addr, f->mask, f->shift);
    if (f->writable) {
      unsigned saved = hw_read(f->addr, 0, 0);
      hw_write(f->addr, 1u << f->shift);
      expect_read(f->name, f->addr, 1u << f->shift);
      hw_write(f->addr, saved);
    }
  }
}

static void check_status_fields(void) {
  unsigned v;
  hw_status(1, 1, 0, 1);
  expect_read("STATUS without QUIESCED", DCB_STATUS,
              DCB_STATUS_LINK_UP_MASK | DCB_STATUS_DRAINING_MASK | DCB_STATUS_FLUSH_MASK);
  hw_status(0, 0, 1, 0);
  expect_read("STATUS QUIESCED", DCB_STATUS, DCB_STATUS_QUIESCED_MASK);

  /* the full count and one less set every bit of each field between them */
  hw_occupancy(SPEC_TRACKER_DEPTH, SPEC_TRACKER_DEPTH - 1u, SPEC_COMPACK_DEPTH, SPEC_SNOOP_DEPTH - 1u);
  v = hw_read(DCB_OCC_TRACKER, 0, 0);
  hw_occupancy(SPEC_TRACKER_DEPTH - 1u, SPEC_TRACKER_DEPTH, SPEC_COMPACK_DEPTH - 1u, SPEC_SNOOP_DEPTH);
  v |= hw_read(DCB_OCC_TRACKER, 0, 0);
  expect(v == (DCB_OCC_TRACKER_OUTBOUND_MASK | DCB_OCC_TRACKER_INBOUND_MASK), "OCC_TRACKER fields",
         DCB_OCC_TRACKER, v, DCB_OCC_TRACKER_OUTBOUND_MASK | DCB_OCC_TRACKER_INBOUND_MASK);
  v = hw_read(DCB_OCC_TABLE, 0, 0);
  hw_occupancy(SPEC_TRACKER_DEPTH, SPEC_TRACKER_DEPTH - 1u, SPEC_COMPACK_DEPTH, SPEC_SNOOP_DEPTH - 1u);
  v |= hw_read(DCB_OCC_TABLE, 0, 0);
  expect(v == (DCB_OCC_TABLE_COMPACK_MASK | DCB_OCC_TABLE_SNOOP_MASK), "OCC_TABLE fields",
         DCB_OCC_TABLE, v, DCB_OCC_TABLE_COMPACK_MASK | DCB_OCC_TABLE_SNOOP_MASK);
  hw_occupancy(100u, 37u, 5u, 31u);
  v = hw_read(DCB_OCC_TRACKER, 0, 0);
  expect(DCB_FIELD_GET(DCB_OCC_TRACKER_OUTBOUND, v) == 100u, "OUTBOUND value", DCB_OCC_TRACKER, v, 100u);
  expect(DCB_FIELD_GET(DCB_OCC_TRACKER_INBOUND, v) == 37u, "INBOUND value", DCB_OCC_TRACKER, v, 37u);
  v = hw_read(DCB_OCC_TABLE, 0, 0);
  expect(DCB_FIELD_GET(DCB_OCC_TABLE_COMPACK, v) == 5u, "COMPACK value", DCB_OCC_TABLE, v, 5u);
  expect(DCB_FIELD_GET(DCB_OCC_TABLE_SNOOP, v) == 31u, "SNOOP value", DCB_OCC_TABLE, v, 31u);
  hw_occupancy(0u, 0u, 0u, 0u);
}

static void check_log(void) {
  unsigned v, i;
  int pop;
  hw_log_head(1, DCB_ERR_LOG_DEPTH, 0x1Fu, 0x3u, 0x1Fu, 0xFFu, 0x7u, 0xFFFFu);
  v = hw_read(DCB_ERR_LOG_STATUS, 0, 0);
  hw_log_head(1, DCB_ERR_LOG_DEPTH - 1u, 0x1Fu, 0x3u, 0x1Fu, 0xFFu, 0x7u, 0xFFFFu);
  v |= hw_read(DCB_ERR_LOG_STATUS, 0, 0);
  expect(v == DCB_ERR_LOG_STATUS_COUNT_MASK, "ERR_LOG_STATUS COUNT", DCB_ERR_LOG_STATUS, v,
         DCB_ERR_LOG_STATUS_COUNT_MASK);
  expect_read("ERR_LOG_HEAD1 fields", DCB_ERR_LOG_HEAD1,
              DCB_ERR_LOG_HEAD1_TAG_MASK | DCB_ERR_LOG_HEAD1_GEN_MASK | DCB_ERR_LOG_HEAD1_FLIT_MASK);
  expect_read("ERR_LOG_HEAD0 fields", DCB_ERR_LOG_HEAD0,
              DCB_ERR_LOG_HEAD0_CAUSE_MASK | DCB_ERR_LOG_HEAD0_CLASS_MASK |
                  DCB_ERR_LOG_HEAD0_OPCODE_MASK | DCB_ERR_LOG_HEAD0_VALID_MASK);

  hw_log_head(1, 7u, DCB_CAUSE_LATE_RESPONSE, DCB_CLASS_RSP, 0x11u, 0xA5u, 6u, 0x1234u);
  v = hw_read(DCB_ERR_LOG_HEAD0, 0, &pop);
  expect(DCB_FIELD_GET(DCB_ERR_LOG_HEAD0_CAUSE, v) == DCB_CAUSE_LATE_RESPONSE, "CAUSE value",
         DCB_ERR_LOG_HEAD0, v, DCB_CAUSE_LATE_RESPONSE);
  expect(DCB_FIELD_GET(DCB_ERR_LOG_HEAD0_CLASS, v) == DCB_CLASS_RSP, "CLASS value",
         DCB_ERR_LOG_HEAD0, v, DCB_CLASS_RSP);
  expect(DCB_FIELD_GET(DCB_ERR_LOG_HEAD0_OPCODE, v) == 0x11u, "OPCODE value", DCB_ERR_LOG_HEAD0, v, 0x11u);
  expect(DCB_FIELD_GET(DCB_ERR_LOG_HEAD0_VALID, v) == 1u, "VALID value", DCB_ERR_LOG_HEAD0, v, 1u);
  expect(pop == 0, "HEAD0 read pops", DCB_ERR_LOG_HEAD0, pop, 0);

  v = hw_read(DCB_ERR_LOG_HEAD1, 0, &pop);
  expect(DCB_FIELD_GET(DCB_ERR_LOG_HEAD1_TAG, v) == 0xA5u, "TAG value", DCB_ERR_LOG_HEAD1, v, 0xA5u);
  expect(DCB_FIELD_GET(DCB_ERR_LOG_HEAD1_GEN, v) == 6u, "GEN value", DCB_ERR_LOG_HEAD1, v, 6u);
  expect(DCB_FIELD_GET(DCB_ERR_LOG_HEAD1_FLIT, v) == 0x1234u, "FLIT value", DCB_ERR_LOG_HEAD1, v, 0x1234u);
  expect(pop == 1, "HEAD1 read does not pop", DCB_ERR_LOG_HEAD1, pop, 1);

  hw_log_head(0, 0u, 0u, 0u, 0u, 0u, 0u, 0u);
  v = hw_read(DCB_ERR_LOG_HEAD1, 0, &pop);
  expect(v == 0u && pop == 0, "empty HEAD1 read", DCB_ERR_LOG_HEAD1, v, 0u);
  expect_read("empty HEAD0", DCB_ERR_LOG_HEAD0, 0u);

  hw_log_lost(0xFFFFu);
  expect_read("OVERFLOW field", DCB_ERR_LOG_STATUS, DCB_ERR_LOG_STATUS_OVERFLOW_MASK);
  hw_log_lost(3u);
  v = hw_read(DCB_ERR_LOG_STATUS, 0, 0);
  expect(DCB_FIELD_GET(DCB_ERR_LOG_STATUS_OVERFLOW, v) == 3u, "OVERFLOW count", DCB_ERR_LOG_STATUS, v,
         DCB_FIELD_PREP(DCB_ERR_LOG_STATUS_OVERFLOW, 3u));
  hw_write(DCB_ERR_LOG_HEAD0, 0u);
  expect(!hw_overflow_cleared(), "OVERFLOW cleared by another write", DCB_ERR_LOG_HEAD0, 1u, 0u);
  hw_write(DCB_ERR_LOG_STATUS, 0u);
  expect(hw_overflow_cleared(), "OVERFLOW not cleared by write", DCB_ERR_LOG_STATUS, 0u, 1u);
  hw_log_lost(0u);

  /* the cause counter saturates with every bit of its field set */
  for (i = 0; i <= DCB_ERR_COUNT_COUNT_MASK; i++) hw_record(DCB_CAUSE_TIMEOUT, 1);
  expect_read("ERR_COUNT saturated", DCB_ERR_COUNT(DCB_CAUSE_TIMEOUT), DCB_ERR_COUNT_COUNT_MASK);
  hw_write(DCB_ERR_COUNT(DCB_CAUSE_TIMEOUT), 0u);
}

/* each counter sits at the address the header gives it */
static void check_counters(void) {
  unsigned c, k, j;
  for (c = DCB_ERR_COUNT_FIRST; c <= DCB_ERR_COUNT_LAST; c++) {
    for (j = 0; j < c; j++) hw_record(c, 0);
  }
  for (c = DCB_ERR_COUNT_FIRST; c <= DCB_ERR_COUNT_LAST; c++) {
    unsigned v = hw_read(DCB_ERR_COUNT(c), 0, 0);
    expect(DCB_FIELD_GET(DCB_ERR_COUNT_COUNT, v) == c, "ERR_COUNT index", DCB_ERR_COUNT(c), v, c);
    hw_write(DCB_ERR_COUNT(c), 0u);
    expect_read("ERR_COUNT cleared by write", DCB_ERR_COUNT(c), 0u);
  }
  for (k = 0; k < DCB_NUM_CLASSES; k++) {
    for (j = 0; j < k + 1u; j++) hw_messages(0, k, 1u);
    for (j = 0; j < k + 5u; j++) hw_messages(1, k, 1u);
  }
  for (k = 0; k < DCB_NUM_CLASSES; k++) {
    expect_read("TX_COUNT index", DCB_TX_COUNT(k), k + 1u);
    expect_read("RX_COUNT index", DCB_RX_COUNT(k), k + 5u);
    hw_write(DCB_TX_COUNT(k), 0u);
    hw_write(DCB_RX_COUNT(k), 0u);
    expect_read("TX_COUNT cleared by write", DCB_TX_COUNT(k), 0u);
    expect_read("RX_COUNT cleared by write", DCB_RX_COUNT(k), 0u);
  }
}

static void check_irq_bit(const char *what, unsigned bit) {
  unsigned v = hw_read(DCB_IRQ_STATUS, 0, 0);
  expect(v == bit, what, DCB_IRQ_STATUS, v, bit);
  hw_write(DCB_IRQ_MASK, IRQ_ALL & ~bit);
  expect(hw_irq() == 1, "unmasked bit raises o_irq", DCB_IRQ_MASK, hw_irq(), 1);
  hw_write(DCB_IRQ_MASK, IRQ_ALL);
  expect(hw_irq() == 0, "masked bit keeps o_irq low", DCB_IRQ_MASK, hw_irq(), 0);
  hw_write(DCB_IRQ_STATUS, bit);
  expect_read("IRQ_STATUS after write 1 to clear", DCB_IRQ_STATUS, 0u);
}

static void check_irq(void) {
  hw_write(DCB_IRQ_STATUS, IRQ_ALL);
  hw_record(DCB_CAUSE_BAD_HEADER, 0);
  check_irq_bit("IRQ ERROR bit", DCB_IRQ_ERROR_MASK);
  hw_record(DCB_CAUSE_BAD_HEADER, 1);
  check_irq_bit("IRQ OVERFLOW bit", DCB_IRQ_OVERFLOW_MASK);
  hw_status(1, 0, 0, 0);
  check_irq_bit("IRQ LINK_UP bit", DCB_IRQ_LINK_UP_MASK);
  hw_status(0, 0, 0, 0);
  check_irq_bit("IRQ LINK_DOWN bit", DCB_IRQ_LINK_DOWN_MASK);
  hw_status(0, 0, 1, 0);
  check_irq_bit("IRQ QUIESCED bit", DCB_IRQ_QUIESCED_MASK);
}

/* cause codes and class numbers in the order of the specification's tables */
static void check_codes(void) {
  static const unsigned causes[] = {
      DCB_CAUSE_BAD_HEADER,          DCB_CAUSE_BAD_CONTROL_WORD,     DCB_CAUSE_UNKNOWN_OPCODE,
      DCB_CAUSE_ORPHAN_RESPONSE,     DCB_CAUSE_DUPLICATE_RESPONSE,   DCB_CAUSE_LATE_RESPONSE,
      DCB_CAUSE_WRONG_BEAT_COUNT,    DCB_CAUSE_ILLEGAL_SNOOP_RESULT, DCB_CAUSE_EXCESS_CREDIT,
      DCB_CAUSE_POOL_OVERRUN,        DCB_CAUSE_FLAGGED_FLIT,         DCB_CAUSE_DUPLICATE_FAR_TAG,
      DCB_CAUSE_TIMEOUT,             DCB_CAUSE_GENERATIONS_EXHAUSTED, DCB_CAUSE_LINK_DOWN,
      DCB_CAUSE_CREDIT_TIMEOUT};
  static const unsigned classes[] = {DCB_CLASS_REQ, DCB_CLASS_SNP, DCB_CLASS_RSP, DCB_CLASS_DAT};
  unsigned i;
  for (i = 0; i < sizeof(causes) / sizeof(causes[0]); i++)
    expect(causes[i] == i + 1u, "cause code", 0u, causes[i], i + 1u);
  expect(DCB_ERR_COUNT_LAST == sizeof(causes) / sizeof(causes[0]), "last cause", 0u,
         DCB_ERR_COUNT_LAST, sizeof(causes) / sizeof(causes[0]));
  for (i = 0; i < DCB_NUM_CLASSES; i++) expect(classes[i] == i, "class number", 0u, classes[i], i);
}

int regs_header_check(void) {
  failures = 0;
  check_codes();
  check_reset();
  check_map();
  check_writable();
  check_fields();
  hw_reset();
  check_status_fields();
  check_log();
  check_counters();
  check_irq();
  return failures;
}
