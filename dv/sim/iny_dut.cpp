#include "iny_dut.h"

#include <cstdlib>
#include <string>
#include <unistd.h>

#if VM_COVERAGE
#include "verilated_cov.h"
#endif

#define INY_BIND_AXI(p)                              \
  do {                                               \
    AxiPins &a = axi[p];                             \
    a.awvalid = &t.s##p##_axi_awvalid;               \
    a.awready = &t.s##p##_axi_awready;               \
    a.awid = &t.s##p##_axi_awid;                     \
    a.awaddr = &t.s##p##_axi_awaddr;                 \
    a.awlen = &t.s##p##_axi_awlen;                   \
    a.awsize = &t.s##p##_axi_awsize;                 \
    a.awburst = &t.s##p##_axi_awburst;               \
    a.awlock = &t.s##p##_axi_awlock;                 \
    a.awuser = &t.s##p##_axi_awuser;                 \
    a.wvalid = &t.s##p##_axi_wvalid;                 \
    a.wready = &t.s##p##_axi_wready;                 \
    a.wdata = &t.s##p##_axi_wdata;                   \
    a.wstrb = &t.s##p##_axi_wstrb;                   \
    a.wlast = &t.s##p##_axi_wlast;                   \
    a.bvalid = &t.s##p##_axi_bvalid;                 \
    a.bready = &t.s##p##_axi_bready;                 \
    a.bid = &t.s##p##_axi_bid;                       \
    a.bresp = &t.s##p##_axi_bresp;                   \
    a.arvalid = &t.s##p##_axi_arvalid;               \
    a.arready = &t.s##p##_axi_arready;               \
    a.arid = &t.s##p##_axi_arid;                     \
    a.araddr = &t.s##p##_axi_araddr;                 \
    a.arlen = &t.s##p##_axi_arlen;                   \
    a.arsize = &t.s##p##_axi_arsize;                 \
    a.arburst = &t.s##p##_axi_arburst;               \
    a.arlock = &t.s##p##_axi_arlock;                 \
    a.rvalid = &t.s##p##_axi_rvalid;                 \
    a.rready = &t.s##p##_axi_rready;                 \
    a.rid = &t.s##p##_axi_rid;                       \
    a.rdata = &t.s##p##_axi_rdata;                   \
    a.rresp = &t.s##p##_axi_rresp;                   \
    a.rlast = &t.s##p##_axi_rlast;                   \
  } while (0)

Dut::Dut(int argc, char **argv) : context_(new VerilatedContext) {
  context_->commandArgs(argc, argv);
  context_->fatalOnError(false);
  top_.reset(new Viny_dcoh(context_.get()));
  Viny_dcoh &t = *top_;

  INY_BIND_AXI(0);
  INY_BIND_AXI(1);
  INY_BIND_AXI(2);
  INY_BIND_AXI(3);

  d2h_req[0] = {&t.d2h_req0_valid, &t.d2h_req0_opcode, &t.d2h_req0_cqid, &t.d2h_req0_addr};
  d2h_req[1] = {&t.d2h_req1_valid, &t.d2h_req1_opcode, &t.d2h_req1_cqid, &t.d2h_req1_addr};
  h2d_rsp[0] = {&t.h2d_rsp0_valid, &t.h2d_rsp0_opcode, &t.h2d_rsp0_go_state, &t.h2d_rsp0_cqid,
                &t.h2d_rsp0_uqid};
  h2d_rsp[1] = {&t.h2d_rsp1_valid, &t.h2d_rsp1_opcode, &t.h2d_rsp1_go_state, &t.h2d_rsp1_cqid,
                &t.h2d_rsp1_uqid};

  t.clk = 0;
  t.rst_n = 0;
  t.link_up = 0;
  t.eval();
}

Dut::~Dut() {
  top_->final();
#if VM_COVERAGE
  // One file per run, named by the test where the runner gives it. Process IDs wrap within a long run of the
  // suite, so a later run could otherwise overwrite an earlier database.
  const char *dir = getenv("INY_COV_DIR");
  const char *name = getenv("INY_COV_NAME");
  const std::string path =
      std::string(dir ? dir : ".") + "/cov_" + (name ? std::string(name) : std::to_string(getpid())) + ".dat";
  context_->coveragep()->write(path.c_str());
#endif
}

void Dut::eval_low() {
  top_->clk = 0;
  top_->eval();
}

void Dut::rise() {
  top_->clk = 1;
  top_->eval();
  ++cycle_;
  context_->timeInc(1);
}

bool Dut::assertion_failed() const { return context_->gotError(); }
