#include <cstdint>
#include <cstdio>
#include <memory>

#include "Vdcb_regs.h"
#include "verilated.h"

extern "C" {
int regs_header_check(void);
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
}

namespace {

std::unique_ptr<VerilatedContext> context;
std::unique_ptr<Vdcb_regs> dut;
int overflow_cleared;

// err_rec_t packing: cause, class, opcode, tag, generation, flit number
uint64_t pack_record(unsigned cause, unsigned cls, unsigned opcode, unsigned tag, unsigned gen,
                     unsigned flit) {
  return (uint64_t(cause & 0x1f) << 34) | (uint64_t(cls & 0x3) << 32) |
         (uint64_t(opcode & 0x1f) << 27) | (uint64_t(tag & 0xff) << 19) |
         (uint64_t(gen & 0x7) << 16) | uint64_t(flit & 0xffff);
}

void idle_inputs() {
  dut->i_apb_psel = 0;
  dut->i_apb_penable = 0;
  dut->i_apb_pwrite = 0;
  dut->i_apb_paddr = 0;
  dut->i_apb_pwdata = 0;
  dut->i_link_en_clr = 0;
  dut->i_link_up = 0;
  dut->i_draining = 0;
  dut->i_quiesced = 1;
  dut->i_flush_req = 0;
  dut->i_occ_outbound = 0;
  dut->i_occ_inbound = 0;
  dut->i_occ_compack = 0;
  dut->i_occ_snoop = 0;
  dut->i_log_valid = 0;
  dut->i_log_rec = 0;
  dut->i_log_count = 0;
  dut->i_log_overflow = 0;
  dut->i_rec_valid = 0;
  dut->i_rec = 0;
  dut->i_rec_logged = 0;
  dut->i_rec_lost = 0;
  dut->i_tx_count = 0;
  dut->i_rx_count = 0;
}

}  // namespace

void hw_cycle(void) {
  dut->i_clk = 0;
  dut->eval();
  context->timeInc(1);
  dut->i_clk = 1;
  dut->eval();
  context->timeInc(1);
  dut->i_clk = 0;
  dut->eval();
}

void hw_reset(void) {
  idle_inputs();
  dut->i_rst_n = 0;
  for (int i = 0; i < 4; i++) hw_cycle();
  dut->i_rst_n = 1;
  dut->eval();
}

unsigned hw_read(unsigned addr, int *err, int *pop) {
  dut->i_apb_psel = 1;
  dut->i_apb_penable = 0;
  dut->i_apb_pwrite = 0;
  dut->i_apb_paddr = addr;
  hw_cycle();
  dut->i_apb_penable = 1;
  dut->eval();
  unsigned data = dut->o_apb_prdata;
  if (!dut->o_apb_pready) std::printf("FAIL read of %03x: pready low\n", addr);
  if (err) *err = dut->o_apb_pslverr;
  if (pop) *pop = dut->o_log_pop;
  hw_cycle();
  dut->i_apb_psel = 0;
  dut->i_apb_penable = 0;
  dut->eval();
  return data;
}

int hw_write(unsigned addr, unsigned data) {
  dut->i_apb_psel = 1;
  dut->i_apb_penable = 0;
  dut->i_apb_pwrite = 1;
  dut->i_apb_paddr = addr;
  dut->i_apb_pwdata = data;
  hw_cycle();
  dut->i_apb_penable = 1;
  dut->eval();
  int err = dut->o_apb_pslverr;
  overflow_cleared = dut->o_log_overflow_clear;
  if (!dut->o_apb_pready) std::printf("FAIL write of %03x: pready low\n", addr);
  hw_cycle();
  dut->i_apb_psel = 0;
  dut->i_apb_penable = 0;
  dut->i_apb_pwrite = 0;
  dut->eval();
  return err;
}

// status and occupancy pass one register stage, so settle two cycles
void hw_status(int link_up, int draining, int quiesced, int flush) {
  dut->i_link_up = link_up;
  dut->i_draining = draining;
  dut->i_quiesced = quiesced;
  dut->i_flush_req = flush;
  hw_cycle();
  hw_cycle();
}

void hw_occupancy(unsigned outbound, unsigned inbound, unsigned compack, unsigned snoop) {
  dut->i_occ_outbound = outbound;
  dut->i_occ_inbound = inbound;
  dut->i_occ_compack = compack;
  dut->i_occ_snoop = snoop;
  hw_cycle();
  hw_cycle();
}

void hw_log_head(int valid, unsigned count, unsigned cause, unsigned cls, unsigned opcode,
                 unsigned tag, unsigned gen, unsigned flit) {
  dut->i_log_valid = valid;
  dut->i_log_count = count;
  dut->i_log_rec = pack_record(cause, cls, opcode, tag, gen, flit);
  dut->eval();
}

void hw_record(unsigned cause, int lost) {
  dut->i_rec_valid = 1;
  dut->i_rec = pack_record(cause, 0, 0, 0, 0, 0);
  dut->i_rec_logged = !lost;
  dut->i_rec_lost = lost;
  hw_cycle();
  dut->i_rec_valid = 0;
  dut->i_rec = 0;
  dut->i_rec_logged = 0;
  dut->i_rec_lost = 0;
  hw_cycle();
  hw_cycle();
}

// the lost count is kept with the log, outside the register block
void hw_log_lost(unsigned count) {
  dut->i_log_overflow = count;
  dut->eval();
}

int hw_overflow_cleared(void) { return overflow_cleared; }

void hw_messages(int rx, unsigned cls, unsigned count) {
  unsigned packed = (count & 0x7u) << (3u * cls);
  if (rx)
    dut->i_rx_count = packed;
  else
    dut->i_tx_count = packed;
  hw_cycle();
  dut->i_rx_count = 0;
  dut->i_tx_count = 0;
  hw_cycle();
  hw_cycle();
}

int hw_irq(void) {
  dut->eval();
  return dut->o_irq;
}

int main(int argc, char **argv) {
  context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  dut = std::make_unique<Vdcb_regs>(context.get());
  hw_reset();
  int failures = regs_header_check();
  dut->final();
  if (failures != 0) {
    std::printf("regs_header_check: %d mismatches\n", failures);
    return 1;
  }
  std::printf("regs_header_check: header matches the register block\n");
  return 0;
}
