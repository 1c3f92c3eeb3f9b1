#include "iny_apb.h"

void ApbDriver::write(uint32_t addr, uint32_t data, Done done, uint8_t strb) {
  ops_.push_back({true, addr, data, strb, done});
}

void ApbDriver::read(uint32_t addr, Done done) { ops_.push_back({false, addr, 0, 0, done}); }

void ApbDriver::observe(uint64_t cycle, bool in_reset) {
  Viny_dcoh &t = dut_.top();
  if (in_reset) {
    phase_ = IDLE;
    return;
  }
  if (phase_ == SETUP) {
    phase_ = ACCESS;
  } else if (phase_ == ACCESS && t.apb_pready) {
    const Op op = ops_.front();
    ops_.pop_front();
    phase_ = IDLE;
    if (t.apb_pslverr) errors().fail(cycle, "apb", "PSLVERR at address 0x%03x", op.addr);
    if (op.write && on_write) on_write(op.addr, op.data, op.strb, cycle);
    if (op.done) op.done(op.write ? 0 : t.apb_prdata, cycle);
  }
}

void ApbDriver::drive(uint64_t, bool in_reset) {
  Viny_dcoh &t = dut_.top();
  if (in_reset) {
    t.apb_psel = t.apb_penable = 0;
    return;
  }
  if (phase_ == IDLE && !ops_.empty()) phase_ = SETUP;
  t.apb_psel = phase_ != IDLE;
  t.apb_penable = phase_ == ACCESS;
  if (phase_ != IDLE) {
    const Op &op = ops_.front();
    t.apb_pwrite = op.write;
    t.apb_paddr = op.addr;
    t.apb_pwdata = op.data;
    t.apb_pstrb = op.write ? op.strb : 0;
  }
}
