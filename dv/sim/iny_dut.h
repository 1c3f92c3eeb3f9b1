#ifndef INY_DUT_H
#define INY_DUT_H

#include <memory>

#include "Viny_dcoh.h"
#include "verilated.h"

struct AxiPins {
  CData *awvalid, *awready, *awid, *awlen, *awsize, *awburst, *awlock, *awuser;
  QData *awaddr;
  CData *wvalid, *wready, *wlast;
  VlWide<16> *wdata;
  QData *wstrb;
  CData *bvalid, *bready, *bid, *bresp;
  CData *arvalid, *arready, *arid, *arlen, *arsize, *arburst, *arlock;
  QData *araddr;
  CData *rvalid, *rready, *rid, *rresp, *rlast;
  VlWide<16> *rdata;
};

struct D2hReqPins {
  CData *valid, *opcode;
  SData *cqid;
  QData *addr;
};

struct H2dRspPins {
  CData *valid, *opcode, *go_state;
  SData *cqid, *uqid;
};

class Dut {
 public:
  Dut(int argc, char **argv);
  ~Dut();

  void eval_low();   // settle with clk low after the inputs changed
  void rise();       // rising edge
  uint64_t cycle() const { return cycle_; }
  bool assertion_failed() const;

  Viny_dcoh &top() { return *top_; }
  AxiPins axi[4];
  D2hReqPins d2h_req[2];
  H2dRspPins h2d_rsp[2];

 private:
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Viny_dcoh> top_;
  uint64_t cycle_ = 0;
};

#endif
