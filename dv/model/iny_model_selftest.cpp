#include <cstdio>
#include <algorithm>
#include <cstring>
#include <functional>
#include <map>
#include <string>
#include <vector>

#include "iny_line_model.h"
#include "iny_log_model.h"
#include "iny_ref_model.h"
#include "iny_scoreboard.h"
#include "iny_snoop_bound.h"
#include "iny_timeout_bound.h"

using namespace iny;

namespace {

constexpr uint64_t kAll = ~0ull;

Line pattern(uint64_t seed) {
  Line value;
  for (int i = 0; i < kLineBytes; ++i) value[i] = uint8_t(seed * 131 + i * 7 + 1);
  return value;
}

void initial_line(uint64_t line, uint8_t *out) {
  for (int i = 0; i < kLineBytes; ++i) out[i] = uint8_t(line * 13 + i);
}

Line initial_of(uint64_t line) {
  Line value;
  initial_line(line, value.data());
  return value;
}

uint32_t read_cqid(uint64_t line, uint32_t index) { return (bank_of(line) << 6) | index; }

// One H2D Rsp as the host sends it
struct Rsp {
  uint32_t opcode;
  uint32_t uqid = 0;
  uint32_t go = go_state::I;
};

// Expected verdict on one H2D Rsp
struct Verdict {
  bool accepted;
  bool retired;
  bool pull;
  int error_class;
  bool either = false;   // an illegal message may log the line or address 0
  bool unbound = false;  // an illegal message logs address 0
};

// A host, a clock and the scoreboard, driven by hand.
class Bench {
 public:
  explicit Bench(SbConfig config = SbConfig{false, 0, {0, 0, 0, 0}, 32})
      : log_(tmpfile()), sb_(config, initial_line) {
    sb_.set_log(log_, 1000);
    sb_.reset_asserted(0);
    sb_.reset_released(4);
    sb_.link_active(10);
    now_ = 20;
  }
  ~Bench() { fclose(log_); }

  Scoreboard &sb() { return sb_; }
  uint64_t now() const { return now_; }
  void wait(uint64_t cycles) { now_ += cycles; }

  Line host(uint64_t line) const {
    auto found = host_.find(line);
    return found != host_.end() ? found->second : initial_of(line);
  }

  // AXI
  void ar(int port, uint32_t id, uint64_t addr, uint32_t len = 0, uint32_t size = 6,
          uint32_t burst = axi_burst::INCR) {
    sb_.ar(AxiAr{port, id, addr, len, size, burst, false, ++now_});
  }
  void r(int port, uint32_t id, const Line &data, uint32_t resp = axi_resp::OKAY,
         bool last = true) {
    AxiR beat{port, id, {}, resp, last, ++now_};
    memcpy(beat.data, data.data(), kLineBytes);
    sb_.r(beat);
  }
  void aw(int port, uint32_t id, uint64_t addr, uint32_t user, uint32_t len = 0,
          uint32_t size = 6, uint32_t burst = axi_burst::INCR) {
    sb_.aw(AxiAw{port, id, addr, len, size, burst, false, ++now_, user});
  }
  void w(int port, const Line &data, uint64_t strb = kAll, bool last = true) {
    AxiW beat{port, {}, strb, last, ++now_};
    memcpy(beat.data, data.data(), kLineBytes);
    sb_.w(beat);
  }
  void b(int port, uint32_t id, uint32_t resp = axi_resp::OKAY) {
    sb_.b(AxiB{port, id, resp, ++now_});
  }

  // link
  void req(uint32_t opcode, uint32_t cqid, uint64_t line) {
    sb_.d2h_req(D2hReq{0, opcode, cqid, line, ++now_});
  }
  void rsp(uint32_t opcode, uint32_t uqid) { sb_.d2h_rsp(D2hRsp{opcode, uqid, ++now_}); }
  void data(uint32_t uqid, uint64_t line, const Line &value, uint64_t byte_en = kAll,
            bool bogus = false, bool poison = false, bool applied = true) {
    D2hData message{uqid, {}, byte_en, bogus, poison, ++now_};
    memcpy(message.data, value.data(), kLineBytes);
    sb_.d2h_data(message);
    if (!bogus && applied) {
      Line merged = host(line);
      merge_line(merged, value, byte_en);
      host_[line] = merged;
    }
  }
  void snoop(uint32_t opcode, uint32_t uqid, uint64_t line) {
    sb_.h2d_req(H2dReq{opcode, uqid, line, ++now_});
  }
  void hrsp(uint32_t opcode, uint32_t cqid, uint32_t uqid = 0, uint32_t go = go_state::I) {
    sb_.h2d_rsp(H2dRsp{0, opcode, cqid, go, uqid, ++now_});
  }
  void go(uint32_t cqid, uint32_t state) { hrsp(h2d_rsp::GO, cqid, 0, state); }

  // Two H2D Rsp messages of one tracker in one cycle, lane 0 first, each checked against its verdict
  void hrsp_pair(uint32_t cqid, uint64_t line, const Rsp &lane0, const Rsp &lane1, const Verdict &want0,
                 const Verdict &want1) {
    const uint64_t cycle = ++now_;
    sb_.h2d_rsp(H2dRsp{0, lane0.opcode, cqid, lane0.go, lane0.uqid, cycle});
    check_verdict("lane 0", line, want0);
    sb_.h2d_rsp(H2dRsp{1, lane1.opcode, cqid, lane1.go, lane1.uqid, cycle});
    check_verdict("lane 1", line, want1);
  }
  void hrsp_checked(uint32_t cqid, uint64_t line, const Rsp &message, const Verdict &want) {
    sb_.h2d_rsp(H2dRsp{0, message.opcode, cqid, message.go, message.uqid, ++now_});
    check_verdict("later message", line, want);
  }
  void check_verdict(const char *which, uint64_t line, const Verdict &want) {
    const RspVerdict &got = sb_.last_rsp();
    bool good = got.accepted == want.accepted && got.retired == want.retired && got.pull == want.pull &&
                got.error_class == want.error_class;
    if (!want.accepted) good = good && got.line == (want.unbound ? 0 : line) && got.line_either == want.either;
    if (good) return;
    fprintf(log_,
            "self-test: cycle %llu %s verdict accepted %d retired %d pull %d class %d line 0x%llx either %d, "
            "expected accepted %d retired %d pull %d class %d\n",
            (unsigned long long)now_, which, got.accepted, got.retired, got.pull, got.error_class,
            (unsigned long long)got.line, got.line_either, want.accepted, want.retired, want.pull, want.error_class);
    ++misses_;
  }
  int misses() const { return misses_; }

  void hdata(uint32_t cqid, const Line &value, bool poison = false) {
    H2dData message{cqid, {}, poison, ++now_};
    memcpy(message.data, value.data(), kLineBytes);
    sb_.h2d_data(message);
  }

  // Common flows
  void read_miss(int port, uint32_t id, uint64_t line, uint32_t cqid_index, uint32_t state,
                 uint32_t opcode = d2h_req::RdAny) {
    const uint32_t cqid = read_cqid(line, cqid_index);
    ar(port, id, line << 6);
    req(opcode, cqid, line);
    go(cqid, state);
    hdata(cqid, host(line));
    r(port, id, host(line));
  }
  void own_write(int port, uint32_t id, uint64_t line, const Line &value, uint64_t strb = kAll) {
    aw(port, id, line << 6, write_class::Ownership);
    w(port, value, strb);
    b(port, id);
  }
  void flush_all() {
    req(d2h_req::CacheFlushed, kCqidCacheFlushed, 0);
    go(kCqidCacheFlushed, go_state::I);
  }

  int finish() {
    sb_.final_check([this](uint64_t line, uint8_t *out) {
      const Line value = host(line);
      memcpy(out, value.data(), kLineBytes);
    });
    return sb_.errors();
  }

  std::string log_text() {
    fflush(log_);
    rewind(log_);
    std::string text;
    char buffer[512];
    while (fgets(buffer, sizeof buffer, log_)) text += buffer;
    return text;
  }

 private:
  FILE *log_;
  Scoreboard sb_;
  uint64_t now_ = 0;
  std::map<uint64_t, Line> host_;
  int misses_ = 0;
};

struct Case {
  std::string name;
  const char *expect;  // nullptr: no error allowed, else text of the first expected error
  std::function<void(Bench &)> body;
  SbConfig config = SbConfig{false, 0, {0, 0, 0, 0}, 32};
  int anomalies = -1;  // host messages the block must drop, -1 when not counted
};

constexpr uint64_t X = 0x1234;
constexpr uint64_t Y = 0x2235;
constexpr uint32_t kW0 = kCqidWriteBase;
constexpr uint32_t kW1 = kCqidWriteBase + 1;

// LEGAL SEQUENCES

void dirty_line(Bench &t, uint64_t line, const Line &value) {
  t.read_miss(0, 1, line, 0, go_state::E);
  t.own_write(1, 2, line, value);
}

// A strong write of X held behind the unissued DirtyEvict of the M line, and the TIMEOUT of that evict logged.
void parked_on_timed_out_evict(Bench &t) {
  dirty_line(t, X, pattern(7));
  t.sb().set_timeout_tick(16, t.now());
  t.aw(0, 3, X << 6, write_class::Strong);
  t.w(0, pattern(8));
  t.wait(130);
  t.sb().timeout_logged(kUnboundId, X, t.now());
}

std::vector<Case> legal_cases() {
  std::vector<Case> cases;

  cases.push_back({"read miss, GO-E, SnpInv RspIHitSE", nullptr, [](Bench &t) {
                     t.read_miss(0, 1, X, 3, go_state::E);
                     t.snoop(h2d_req::SnpInv, 7, X);
                     t.rsp(d2h_rsp::RspIHitSE, 7);
                     t.flush_all();
                   }});

  cases.push_back({"ownership hit on E, SnpData forwards new data", nullptr, [](Bench &t) {
                     dirty_line(t, X, pattern(1));
                     t.snoop(h2d_req::SnpData, 9, X);
                     t.data(9, X, pattern(1));
                     t.rsp(d2h_rsp::RspSFwdM, 9);
                     t.ar(2, 0, X << 6);
                     t.r(2, 0, pattern(1));
                     t.flush_all();
                   }});

  cases.push_back({"DirtyEvict, SnpInv RspIFwdM, GO_WritePull, Bogus 1", nullptr, [](Bench &t) {
                     dirty_line(t, X, pattern(2));
                     t.req(d2h_req::DirtyEvict, kW0, X);
                     t.snoop(h2d_req::SnpInv, 11, X);
                     t.rsp(d2h_rsp::RspIFwdM, 11);
                     t.data(11, X, pattern(2));
                     t.hrsp(h2d_rsp::GO_WritePull, kW0, 12);
                     t.data(12, X, pattern(2), kAll, true);
                     t.flush_all();
                   }});

  cases.push_back({"second snoop after the DirtyEvict data left, RspIHitI, Bogus 1", nullptr, [](Bench &t) {
                     dirty_line(t, X, pattern(2));
                     t.req(d2h_req::DirtyEvict, kW0, X);
                     t.snoop(h2d_req::SnpInv, 11, X);
                     t.rsp(d2h_rsp::RspIFwdM, 11);
                     t.data(11, X, pattern(2));
                     t.snoop(h2d_req::SnpInv, 13, X);
                     t.rsp(d2h_rsp::RspIHitI, 13);
                     t.hrsp(h2d_rsp::GO_WritePull, kW0, 12);
                     t.data(12, X, pattern(2), kAll, true);
                     t.flush_all();
                   }});

  cases.push_back({"pull committed before the snoop, RspIHitI, Bogus 0", nullptr, [](Bench &t) {
                     dirty_line(t, X, pattern(3));
                     t.req(d2h_req::DirtyEvict, kW0, X);
                     t.hrsp(h2d_rsp::GO_WritePull, kW0, 12);
                     t.snoop(h2d_req::SnpInv, 11, X);
                     t.rsp(d2h_rsp::RspIHitI, 11);
                     t.data(12, X, pattern(3));
                     t.flush_all();
                   }});

  cases.push_back({"GO_WritePull overtakes the snoop, pull not yet committed", nullptr,
                   [](Bench &t) {
                     dirty_line(t, X, pattern(4));
                     t.req(d2h_req::DirtyEvict, kW0, X);
                     t.hrsp(h2d_rsp::GO_WritePull, kW0, 12);
                     t.snoop(h2d_req::SnpInv, 11, X);
                     t.rsp(d2h_rsp::RspIFwdM, 11);
                     t.data(11, X, pattern(4));
                     t.data(12, X, pattern(4), kAll, true);
                     t.flush_all();
                   }});

  cases.push_back({"evict issued before the snoop transfers after its answer", nullptr,
                   [](Bench &t) {
                     dirty_line(t, X, pattern(5));
                     t.snoop(h2d_req::SnpInv, 11, X);
                     t.rsp(d2h_rsp::RspIFwdM, 11);
                     t.data(11, X, pattern(5));
                     t.req(d2h_req::DirtyEvict, kW0, X);
                     t.hrsp(h2d_rsp::GO_WritePull, kW0, 12);
                     t.data(12, X, pattern(5), kAll, true);
                     t.flush_all();
                   }});

  cases.push_back({"snoop pending across the evict request, Bogus 1", nullptr, [](Bench &t) {
                     dirty_line(t, X, pattern(6));
                     t.snoop(h2d_req::SnpData, 11, X);
                     t.req(d2h_req::DirtyEvict, kW0, X);
                     t.hrsp(h2d_rsp::GO_WritePull, kW0, 12);
                     t.data(12, X, pattern(6), kAll, true);
                     t.data(11, X, pattern(6));
                     t.rsp(d2h_rsp::RspIFwdM, 11);
                     t.flush_all();
                   }});

  cases.push_back({"CleanEvict answered GO_WritePull and GO_WritePull_Drop", nullptr,
                   [](Bench &t) {
                     t.read_miss(0, 1, X, 0, go_state::E);
                     t.req(d2h_req::CleanEvict, kW0, X);
                     t.snoop(h2d_req::SnpInv, 3, X);
                     t.rsp(d2h_rsp::RspIHitSE, 3);
                     t.hrsp(h2d_rsp::GO_WritePull, kW0, 4);
                     t.data(4, X, initial_of(X));
                     t.read_miss(0, 1, Y, 1, go_state::S);
                     t.req(d2h_req::CleanEvict, kW1, Y);
                     t.hrsp(h2d_rsp::GO_WritePull_Drop, kW1);
                     t.flush_all();
                   },
                   SbConfig{false, 2, {0, 0, 0, 0}, 32}});

  cases.push_back({"weak full write, ExtCmp first, then read miss", nullptr, [](Bench &t) {
                     t.aw(0, 4, X << 6, write_class::Weak);
                     t.w(0, pattern(7));
                     t.req(d2h_req::WOWrInvF, kW0, X);
                     t.hrsp(h2d_rsp::ExtCmp, kW0);
                     t.hrsp(h2d_rsp::Fast_GO_WritePull, kW0, 20);
                     t.data(20, X, pattern(7));
                     t.b(0, 4);
                     t.read_miss(1, 0, X, 2, go_state::S);
                     t.flush_all();
                   }});

  cases.push_back({"partial WrInv with WritePull then GO-I", nullptr, [](Bench &t) {
                     const uint64_t strb = 0x00000000ffff0000ull;
                     t.aw(3, 9, X << 6, write_class::Strong);
                     t.w(3, pattern(8), strb);
                     t.req(d2h_req::WrInv, kW0, X);
                     t.hrsp(h2d_rsp::WritePull, kW0, 30);
                     t.data(30, X, pattern(8), strb);
                     t.go(kW0, go_state::I);
                     t.b(3, 9);
                     Line expected = initial_of(X);
                     merge_line(expected, pattern(8), strb);
                     t.read_miss(1, 0, X, 2, go_state::I);
                     t.ar(2, 0, X << 6);
                     t.req(d2h_req::RdAny, read_cqid(X, 4), X);
                     t.hdata(read_cqid(X, 4), expected);
                     t.go(read_cqid(X, 4), go_state::I);
                     t.r(2, 0, expected);
                     t.flush_all();
                   }});

  cases.push_back({"ordered write waits for the weak write's ExtCmp", nullptr, [](Bench &t) {
                     t.aw(0, 1, X << 6, write_class::Weak);
                     t.w(0, pattern(9));
                     t.req(d2h_req::WOWrInvF, kW0, X);
                     t.hrsp(h2d_rsp::Fast_GO_WritePull, kW0, 40);
                     t.data(40, X, pattern(9));
                     t.aw(0, 2, Y << 6, write_class::Strong);
                     t.w(0, pattern(10));
                     t.hrsp(h2d_rsp::ExtCmp, kW0);
                     t.req(d2h_req::ItoMWr, kW1, Y);
                     t.hrsp(h2d_rsp::GO_WritePull, kW1, 41);
                     t.b(0, 1);
                     t.b(0, 2);
                     t.data(41, Y, pattern(10));
                     t.flush_all();
                   },
                   SbConfig{false, 0, {0x0004, 0, 0, 0}, 32}});

  cases.push_back({"GO-Err returns the H2D Data with SLVERR", nullptr, [](Bench &t) {
                     const uint32_t cqid = read_cqid(X, 5);
                     t.ar(0, 1, X << 6);
                     t.req(d2h_req::RdAny, cqid, X);
                     t.hdata(cqid, pattern(11));
                     t.go(cqid, go_state::Err);
                     t.r(0, 1, pattern(11), axi_resp::SLVERR);
                     t.flush_all();
                   }});

  cases.push_back({"RdShared with CTRL.RD_SHARED set", nullptr,
                   [](Bench &t) {
                     t.read_miss(0, 1, X, 0, go_state::S, d2h_req::RdShared);
                     t.flush_all();
                   },
                   SbConfig{true, 0, {0, 0, 0, 0}, 32}});

  cases.push_back({"two ports write one M line, a read sees either order", nullptr,
                   [](Bench &t) {
                     dirty_line(t, X, pattern(12));
                     t.ar(3, 5, X << 6);
                     t.aw(0, 1, X << 6, write_class::Ownership);
                     t.aw(1, 1, X << 6, write_class::Ownership);
                     t.w(0, pattern(13));
                     t.w(1, pattern(14));
                     t.r(3, 5, pattern(14));
                     t.b(1, 1);
                     t.b(0, 1);
                     t.snoop(h2d_req::SnpInv, 2, X);
                     t.data(2, X, pattern(13));
                     t.rsp(d2h_rsp::RspIFwdM, 2);
                     t.flush_all();
                   }});

  cases.push_back({"GO seen after the snoop: answered from the install", nullptr,
                   [](Bench &t) {
                     const uint32_t cqid = read_cqid(X, 6);
                     t.ar(0, 1, X << 6);
                     t.req(d2h_req::RdAny, cqid, X);
                     t.snoop(h2d_req::SnpInv, 5, X);
                     t.go(cqid, go_state::E);
                     t.hdata(cqid, t.host(X));
                     t.rsp(d2h_rsp::RspIHitSE, 5);
                     t.r(0, 1, t.host(X));
                     t.flush_all();
                   }});

  cases.push_back({"GO seen after the snoop: answered before it", nullptr, [](Bench &t) {
                     const uint32_t cqid = read_cqid(X, 6);
                     t.ar(0, 1, X << 6);
                     t.req(d2h_req::RdAny, cqid, X);
                     t.snoop(h2d_req::SnpInv, 5, X);
                     t.go(cqid, go_state::E);
                     t.hdata(cqid, t.host(X));
                     t.rsp(d2h_rsp::RspIHitI, 5);
                     t.r(0, 1, t.host(X));
                     t.req(d2h_req::CleanEvictNoData, kW0, X);
                     t.go(kW0, go_state::I);
                     t.flush_all();
                   },
                   SbConfig{false, 1, {0, 0, 0, 0}, 32}});

  cases.push_back({"link down loses the dirty line, reads fail until active", nullptr,
                   [](Bench &t) {
                     dirty_line(t, X, pattern(15));
                     t.ar(0, 3, X << 6);
                     t.sb().link_down(t.now() + 1);
                     t.wait(10);
                     t.ar(1, 3, Y << 6);
                     t.r(0, 3, Line{}, axi_resp::SLVERR);
                     t.r(1, 3, Line{}, axi_resp::SLVERR);
                     t.sb().link_active(t.now() + 1);
                     t.wait(10);
                     t.read_miss(2, 0, X, 0, go_state::S);
                     t.flush_all();
                   }});

  cases.push_back({"narrow INCR, WRAP and FIXED reads over two lines", nullptr, [](Bench &t) {
                     dirty_line(t, X, pattern(16));
                     t.read_miss(0, 1, X + 1, 7, go_state::E);
                     t.ar(2, 1, (X << 6) + 56, 3, 3);
                     t.r(2, 1, pattern(16), axi_resp::OKAY, false);
                     t.r(2, 1, initial_of(X + 1), axi_resp::OKAY, false);
                     t.r(2, 1, initial_of(X + 1), axi_resp::OKAY, false);
                     t.r(2, 1, initial_of(X + 1), axi_resp::OKAY, true);
                     t.ar(2, 2, (X << 6) + 64, 3, 6, axi_burst::WRAP);
                     t.r(2, 2, initial_of(X + 1), axi_resp::OKAY, false);
                     t.r(2, 2, initial_of(X + 2), axi_resp::OKAY, false);
                     t.r(2, 2, initial_of(X + 3), axi_resp::OKAY, false);
                     t.r(2, 2, pattern(16), axi_resp::OKAY, true);
                     t.ar(2, 3, (X << 6) + 8, 2, 2, axi_burst::FIXED);
                     t.r(2, 3, pattern(16), axi_resp::OKAY, false);
                     t.r(2, 3, pattern(16), axi_resp::OKAY, false);
                     t.r(2, 3, pattern(16), axi_resp::OKAY, true);
                     t.req(d2h_req::DirtyEvict, kW0, X);
                     t.hrsp(h2d_rsp::GO_WritePull, kW0, 1);
                     t.data(1, X, pattern(16));
                     t.flush_all();
                   }});

  cases.push_back({"GO_ERR_WritePull on a DirtyEvict: the host drops the data", nullptr,
                   [](Bench &t) {
                     dirty_line(t, X, pattern(17));
                     t.req(d2h_req::DirtyEvict, kW0, X);
                     t.hrsp(h2d_rsp::GO_ERR_WritePull, kW0, 5);
                     t.data(5, X, pattern(17), kAll, false, false, false);
                     t.read_miss(0, 3, X, 1, go_state::S);
                     t.flush_all();
                   }});

  cases.push_back({"allocation off: RdShared, GO-S not cached, ItoMWr", nullptr, [](Bench &t) {
                     t.sb().set_alloc_enable(false, t.now());
                     t.read_miss(0, 1, X, 0, go_state::S, d2h_req::RdShared);
                     t.read_miss(0, 2, X, 1, go_state::S, d2h_req::RdShared);
                     t.aw(1, 3, X << 6, write_class::Ownership);
                     t.w(1, pattern(18));
                     t.req(d2h_req::ItoMWr, kW0, X);
                     t.hrsp(h2d_rsp::GO_WritePull, kW0, 6);
                     t.data(6, X, pattern(18));
                     t.b(1, 3);
                     t.flush_all();
                   }});

  cases.push_back({"poisoned fill: SLVERR reads, evict carries poison", nullptr, [](Bench &t) {
                     const uint32_t cqid = read_cqid(X, 8);
                     t.ar(0, 1, X << 6);
                     t.req(d2h_req::RdAny, cqid, X);
                     t.go(cqid, go_state::M);
                     t.hdata(cqid, t.host(X), true);
                     t.r(0, 1, Line{}, axi_resp::SLVERR);
                     t.ar(1, 1, X << 6);
                     t.r(1, 1, pattern(0), axi_resp::SLVERR);
                     t.req(d2h_req::DirtyEvict, kW0, X);
                     t.hrsp(h2d_rsp::GO_WritePull, kW0, 2);
                     t.data(2, X, t.host(X), kAll, false, true);
                     t.flush_all();
                   }});

  cases.push_back({"tracker timeout: SLVERR with zero data, late GO installs", nullptr,
                   [](Bench &t) {
                     const uint32_t cqid = read_cqid(X, 9);
                     t.sb().set_timeout_tick(100, t.now());
                     t.ar(0, 1, X << 6);
                     t.req(d2h_req::RdAny, cqid, X);
                     t.wait(800);
                     t.r(0, 1, Line{}, axi_resp::SLVERR);
                     t.go(cqid, go_state::S);
                     t.hdata(cqid, t.host(X));
                     t.flush_all();
                   }});

  cases.push_back({"block reset in mid-traffic, then retrain", nullptr, [](Bench &t) {
                     dirty_line(t, X, pattern(19));
                     t.ar(0, 3, X << 6);
                     t.aw(1, 3, Y << 6, write_class::Weak);
                     t.sb().reset_asserted(t.now() + 1);
                     t.wait(5);
                     t.sb().reset_released(t.now() + 1);
                     t.wait(300);
                     t.sb().link_active(t.now() + 1);
                     t.wait(5);
                     t.read_miss(2, 0, X, 0, go_state::S);
                     t.flush_all();
                   }});

  cases.push_back({"illegal host answers are dropped by the block", nullptr, [](Bench &t) {
                     const uint32_t cqid = read_cqid(X, 10);
                     t.aw(0, 1, X << 6, write_class::Ownership);
                     t.w(0, pattern(20), 0xff);
                     t.req(d2h_req::RdOwn, cqid, X);
                     t.go(cqid, go_state::S);
                     t.go(400, go_state::I);
                     t.hrsp(h2d_rsp::ExtCmp, kW0 + 5);
                     t.hdata(cqid, t.host(X));
                     t.go(cqid, go_state::M);
                     t.hdata(cqid, t.host(X));
                     t.b(0, 1);
                     Line merged = initial_of(X);
                     merge_line(merged, pattern(20), 0xff);
                     t.req(d2h_req::DirtyEvict, kW1, X);
                     t.hrsp(h2d_rsp::GO_WritePull, kW1, 3);
                     t.data(3, X, merged);
                     t.flush_all();
                   }});

  cases.push_back({"two requests on two lanes in one cycle, partial WOWrInv, CLFlush", nullptr,
                   [](Bench &t) {
                     t.ar(0, 1, X << 6);
                     t.ar(1, 1, Y << 6);
                     const uint64_t cycle = t.now() + 1;
                     t.sb().d2h_req(D2hReq{0, d2h_req::RdAny, read_cqid(X, 0), X, cycle});
                     t.sb().d2h_req(D2hReq{1, d2h_req::RdAny, read_cqid(Y, 0), Y, cycle});
                     t.wait(1);
                     t.go(read_cqid(X, 0), go_state::I);
                     t.go(read_cqid(Y, 0), go_state::I);
                     t.hdata(read_cqid(X, 0), t.host(X));
                     t.hdata(read_cqid(Y, 0), t.host(Y));
                     t.r(0, 1, t.host(X));
                     t.r(1, 1, t.host(Y));
                     t.aw(2, 7, X << 6, write_class::Weak);
                     t.w(2, pattern(21), 0xf0f0);
                     t.req(d2h_req::WOWrInv, kW0, X);
                     t.hrsp(h2d_rsp::Fast_GO_WritePull, kW0, 8);
                     t.data(8, X, pattern(21), 0xf0f0);
                     t.hrsp(h2d_rsp::ExtCmp, kW0);
                     t.b(2, 7);
                     t.aw(3, 7, Y << 6, write_class::Flush);
                     t.w(3, pattern(22));
                     t.req(d2h_req::CLFlush, kCqidClflushBase, Y);
                     t.go(kCqidClflushBase, go_state::I);
                     t.b(3, 7);
                     t.flush_all();
                   }});

  cases.push_back({"GO_WritePull_Drop on a DirtyEvict is dropped, GO_WritePull then pulls the line", nullptr,
                   [](Bench &t) {
                     dirty_line(t, X, pattern(23));
                     t.req(d2h_req::DirtyEvict, kW0, X);
                     t.hrsp(h2d_rsp::GO_WritePull_Drop, kW0);
                     t.hrsp(h2d_rsp::GO_WritePull, kW0, 30);
                     t.data(30, X, pattern(23));
                     t.read_miss(2, 0, X, 1, go_state::S);
                     t.flush_all();
                   }});

  cases.push_back({"GO_WritePull_Drop on an ItoMWr and a WrInv, then their legal answers", nullptr, [](Bench &t) {
                     t.aw(0, 3, X << 6, write_class::Strong);
                     t.w(0, pattern(40));
                     t.req(d2h_req::ItoMWr, kW0, X);
                     t.hrsp(h2d_rsp::GO_WritePull_Drop, kW0);
                     t.hrsp(h2d_rsp::GO_WritePull, kW0, 31);
                     t.data(31, X, pattern(40));
                     t.b(0, 3);
                     t.aw(1, 4, Y << 6, write_class::Strong);
                     t.w(1, pattern(41), 0xff00ff);
                     t.req(d2h_req::WrInv, kW1, Y);
                     t.hrsp(h2d_rsp::GO_WritePull_Drop, kW1);
                     t.hrsp(h2d_rsp::WritePull, kW1, 32);
                     t.hrsp(h2d_rsp::GO_WritePull_Drop, kW1);
                     t.data(32, Y, pattern(41), 0xff00ff);
                     t.go(kW1, go_state::I);
                     t.b(1, 4);
                     t.read_miss(2, 0, X, 1, go_state::S);
                     t.read_miss(2, 0, Y, 2, go_state::S);
                     t.flush_all();
                   }});

  cases.push_back({"GO_WritePull_Drop on a RdOwn, a RdAny and a CLFlush, then their legal answers", nullptr,
                   [](Bench &t) {
                     t.aw(0, 5, X << 6, write_class::Ownership);
                     t.w(0, pattern(42), 0xffff);
                     t.req(d2h_req::RdOwn, read_cqid(X, 3), X);
                     t.hrsp(h2d_rsp::GO_WritePull_Drop, read_cqid(X, 3));
                     t.go(read_cqid(X, 3), go_state::E);
                     t.hrsp(h2d_rsp::GO_WritePull_Drop, read_cqid(X, 3));
                     t.hdata(read_cqid(X, 3), t.host(X));
                     t.b(0, 5);
                     Line merged = t.host(X);
                     merge_line(merged, pattern(42), 0xffff);
                     t.ar(1, 0, X << 6);
                     t.r(1, 0, merged);
                     t.ar(2, 1, Y << 6);
                     t.req(d2h_req::RdAny, read_cqid(Y, 4), Y);
                     t.hrsp(h2d_rsp::GO_WritePull_Drop, read_cqid(Y, 4));
                     t.go(read_cqid(Y, 4), go_state::S);
                     t.hdata(read_cqid(Y, 4), t.host(Y));
                     t.r(2, 1, t.host(Y));
                     t.aw(3, 2, (Y + 8) << 6, write_class::Flush);
                     t.w(3, pattern(43));
                     t.req(d2h_req::CLFlush, kCqidClflushBase + 1, Y + 8);
                     t.hrsp(h2d_rsp::GO_WritePull_Drop, kCqidClflushBase + 1);
                     t.go(kCqidClflushBase + 1, go_state::I);
                     t.b(3, 2);
                     t.req(d2h_req::DirtyEvict, kW0, X);
                     t.hrsp(h2d_rsp::GO_WritePull, kW0, 33);
                     t.data(33, X, merged);
                     t.flush_all();
                   }});

  cases.push_back({"GO_WritePull_Drop on a weak write, CacheFlushed and a free CQID", nullptr, [](Bench &t) {
                     t.hrsp(h2d_rsp::GO_WritePull_Drop, kW1);
                     t.hrsp(h2d_rsp::GO_WritePull_Drop, read_cqid(X, 9));
                     t.aw(0, 6, X << 6, write_class::Weak);
                     t.w(0, pattern(44));
                     t.req(d2h_req::WOWrInvF, kW0, X);
                     t.hrsp(h2d_rsp::GO_WritePull_Drop, kW0);
                     t.hrsp(h2d_rsp::Fast_GO_WritePull, kW0, 34);
                     t.data(34, X, pattern(44));
                     t.hrsp(h2d_rsp::GO_WritePull_Drop, kW0);
                     t.hrsp(h2d_rsp::ExtCmp, kW0);
                     t.b(0, 6);
                     t.req(d2h_req::CacheFlushed, kCqidCacheFlushed, 0);
                     t.hrsp(h2d_rsp::GO_WritePull_Drop, kCqidCacheFlushed);
                     t.go(kCqidCacheFlushed, go_state::I);
                   }});

  cases.push_back({"DirtyEvict of a line dirtied by a write whose B is still owed", nullptr,
                   [](Bench &t) {
                     t.read_miss(0, 1, X, 0, go_state::E);
                     t.aw(1, 2, X << 6, write_class::Ownership);
                     t.w(1, pattern(24));
                     t.snoop(h2d_req::SnpData, 6, X);
                     t.rsp(d2h_rsp::RspSFwdM, 6);
                     t.data(6, X, pattern(24));
                     t.b(1, 2);
                     t.aw(1, 2, X << 6, write_class::Ownership);
                     t.w(1, pattern(25), 0xff00);
                     t.req(d2h_req::RdOwn, read_cqid(X, 1), X);
                     t.go(read_cqid(X, 1), go_state::E);
                     t.hdata(read_cqid(X, 1), t.host(X));
                     t.b(1, 2);
                     Line merged = pattern(24);
                     merge_line(merged, pattern(25), 0xff00);
                     t.aw(2, 2, X << 6, write_class::Ownership);
                     t.w(2, pattern(26), 0xff);
                     merge_line(merged, pattern(26), 0xff);
                     t.req(d2h_req::DirtyEvict, kW0, X);
                     t.b(2, 2);
                     t.hrsp(h2d_rsp::GO_WritePull, kW0, 7);
                     t.data(7, X, merged);
                     t.flush_all();
                   }});

  cases.push_back({"ownership write waiting on a GO-E fill hits, DirtyEvict before its B", nullptr,
                   [](Bench &t) {
                     const uint32_t cqid = read_cqid(X, 0);
                     t.ar(0, 1, X << 6);
                     t.req(d2h_req::RdAny, cqid, X);
                     t.aw(1, 2, X << 6, write_class::Ownership);
                     t.w(1, pattern(27), 0xff);
                     t.go(cqid, go_state::E);
                     t.hdata(cqid, t.host(X));
                     t.r(0, 1, t.host(X));
                     Line merged = t.host(X);
                     merge_line(merged, pattern(27), 0xff);
                     t.req(d2h_req::DirtyEvict, kW0, X);
                     t.hrsp(h2d_rsp::GO_WritePull, kW0, 8);
                     t.data(8, X, merged);
                     t.b(1, 2);
                     t.flush_all();
                   }});

  cases.push_back({"full ownership write waiting on a poisoned fill clears the poison", nullptr,
                   [](Bench &t) {
                     const uint32_t cqid = read_cqid(X, 0);
                     t.aw(1, 2, X << 6, write_class::Ownership);
                     t.w(1, pattern(28), 0xff);
                     t.req(d2h_req::RdOwn, cqid, X);
                     t.aw(1, 3, X << 6, write_class::Ownership);
                     t.w(1, pattern(29));
                     t.hdata(cqid, t.host(X), true);
                     t.go(cqid, go_state::E);
                     t.b(1, 2);
                     t.req(d2h_req::DirtyEvict, kW0, X);
                     t.hrsp(h2d_rsp::GO_WritePull, kW0, 9);
                     t.data(9, X, pattern(29));
                     t.b(1, 3);
                     t.flush_all();
                   }});

  cases.push_back({"two partial strong writes from two ports, the younger one goes first", nullptr,
                   [](Bench &t) {
                     t.aw(0, 4, X << 6, write_class::Strong);
                     t.w(0, pattern(35), 0xff00);
                     t.aw(3, 0, X << 6, write_class::Strong);
                     t.w(3, pattern(36), 0x1);
                     t.req(d2h_req::WrInv, kW0, X);
                     t.hrsp(h2d_rsp::WritePull, kW0, 13);
                     t.data(13, X, pattern(36), 0x1);
                     t.go(kW0, go_state::I);
                     t.b(3, 0);
                     t.req(d2h_req::WrInv, kW1, X);
                     t.hrsp(h2d_rsp::WritePull, kW1, 14);
                     t.data(14, X, pattern(35), 0xff00);
                     t.go(kW1, go_state::I);
                     t.b(0, 4);
                     t.flush_all();
                   }});

  cases.push_back({"two full ownership writes from two ports, the younger one takes the first RdOwnNoData",
                   nullptr, [](Bench &t) {
                     t.aw(0, 5, X << 6, write_class::Ownership);
                     t.w(0, pattern(37));
                     t.aw(3, 1, X << 6, write_class::Ownership);
                     t.w(3, pattern(38));
                     t.req(d2h_req::RdOwnNoData, read_cqid(X, 0), X);
                     t.go(read_cqid(X, 0), go_state::M);
                     t.b(3, 1);
                     t.req(d2h_req::DirtyEvict, kW0, X);
                     t.hrsp(h2d_rsp::GO_WritePull, kW0, 15);
                     t.data(15, X, pattern(38));
                     t.req(d2h_req::RdOwnNoData, read_cqid(X, 1), X);
                     t.go(read_cqid(X, 1), go_state::M);
                     t.b(0, 5);
                     t.req(d2h_req::DirtyEvict, kW1, X);
                     t.hrsp(h2d_rsp::GO_WritePull, kW1, 16);
                     t.data(16, X, pattern(37));
                     t.flush_all();
                   }});

  cases.push_back({"ownership write hits E after a SnpCur answered RspVHitV, DirtyEvict before its B",
                   nullptr, [](Bench &t) {
                     const uint32_t cqid = read_cqid(X, 0);
                     t.ar(0, 1, X << 6);
                     t.req(d2h_req::RdAny, cqid, X);
                     t.aw(1, 2, X << 6, write_class::Ownership);
                     t.w(1, pattern(39), 0xf0);
                     t.hdata(cqid, t.host(X));
                     t.go(cqid, go_state::E);
                     t.snoop(h2d_req::SnpCur, 17, X);
                     t.rsp(d2h_rsp::RspVHitV, 17);
                     t.r(0, 1, t.host(X));
                     Line merged = t.host(X);
                     merge_line(merged, pattern(39), 0xf0);
                     t.req(d2h_req::DirtyEvict, kW0, X);
                     t.hrsp(h2d_rsp::GO_WritePull, kW0, 18);
                     t.data(18, X, merged);
                     t.b(1, 2);
                     t.flush_all();
                   }});

  cases.push_back({"two reads from two ports, the younger one is served by the first GO-I fill",
                   nullptr, [](Bench &t) {
                     const uint32_t first = read_cqid(X, 0);
                     const uint32_t second = read_cqid(X, 1);
                     t.ar(0, 1, X << 6);
                     t.ar(3, 2, X << 6);
                     t.req(d2h_req::RdAny, first, X);
                     t.hdata(first, t.host(X));
                     t.go(first, go_state::I);
                     t.r(3, 2, t.host(X));
                     t.req(d2h_req::RdAny, second, X);
                     t.hdata(second, t.host(X));
                     t.go(second, go_state::I);
                     t.r(0, 1, t.host(X));
                     t.flush_all();
                   }});

  cases.push_back({"two flush writes from two ports, the younger one completes first", nullptr,
                   [](Bench &t) {
                     t.aw(0, 6, X << 6, write_class::Flush);
                     t.w(0, pattern(40));
                     t.aw(3, 3, X << 6, write_class::Flush);
                     t.w(3, pattern(41));
                     t.req(d2h_req::CLFlush, kCqidClflushBase, X);
                     t.go(kCqidClflushBase, go_state::I);
                     t.b(3, 3);
                     t.req(d2h_req::CLFlush, kCqidClflushBase + 1, X);
                     t.go(kCqidClflushBase + 1, go_state::I);
                     t.b(0, 6);
                     t.flush_all();
                   }});

  {
    Case drop{"ownership write drops an S copy silently under CleanEvict, SnpData RspIHitI", nullptr,
              [](Bench &t) {
                const uint32_t cqid = read_cqid(X, 1);
                t.read_miss(0, 1, X, 0, go_state::S);
                t.aw(1, 2, X << 6, write_class::Ownership);
                t.w(1, pattern(42), 0xff);
                t.snoop(h2d_req::SnpData, 19, X);
                t.rsp(d2h_rsp::RspIHitI, 19);
                t.req(d2h_req::RdOwn, cqid, X);
                t.hdata(cqid, t.host(X));
                t.go(cqid, go_state::E);
                t.b(1, 2);
                Line merged = t.host(X);
                merge_line(merged, pattern(42), 0xff);
                t.req(d2h_req::DirtyEvict, kW0, X);
                t.hrsp(h2d_rsp::GO_WritePull, kW0, 20);
                t.data(20, X, merged);
                t.flush_all();
              }};
    drop.config = SbConfig{false, clean_policy::Evict, {0, 0, 0, 0}, 32};
    cases.push_back(drop);
  }

  cases.push_back({"SnpInv forwards the poisoned data of an issued DirtyEvict", nullptr,
                   [](Bench &t) {
                     const uint32_t cqid = read_cqid(X, 0);
                     t.ar(0, 1, X << 6);
                     t.req(d2h_req::RdAny, cqid, X);
                     t.hdata(cqid, t.host(X), true);
                     t.go(cqid, go_state::M);
                     t.r(0, 1, t.host(X), axi_resp::SLVERR);
                     t.req(d2h_req::DirtyEvict, kW0, X);
                     t.snoop(h2d_req::SnpInv, 21, X);
                     t.rsp(d2h_rsp::RspIFwdM, 21);
                     t.data(21, X, t.host(X), kAll, false, true);
                     t.hrsp(h2d_rsp::GO_WritePull, kW0, 22);
                     t.data(22, X, t.host(X), kAll, true, true);
                     t.flush_all();
                   }});

  cases.push_back({"full ownership write on a poisoned M line clears the poison before its B",
                   nullptr, [](Bench &t) {
                     const uint32_t cqid = read_cqid(X, 0);
                     t.ar(0, 1, X << 6);
                     t.req(d2h_req::RdAny, cqid, X);
                     t.hdata(cqid, t.host(X), true);
                     t.go(cqid, go_state::M);
                     t.r(0, 1, t.host(X), axi_resp::SLVERR);
                     t.aw(1, 2, X << 6, write_class::Ownership);
                     t.w(1, pattern(30));
                     t.req(d2h_req::DirtyEvict, kW0, X);
                     t.hrsp(h2d_rsp::GO_WritePull, kW0, 10);
                     t.data(10, X, pattern(30));
                     t.b(1, 2);
                     t.flush_all();
                   }});

  cases.push_back({"read looked up on a poisoned S line fails after the line left", nullptr,
                   [](Bench &t) {
                     const uint32_t cqid = read_cqid(X, 0);
                     t.ar(0, 1, X << 6);
                     t.req(d2h_req::RdAny, cqid, X);
                     t.hdata(cqid, t.host(X), true);
                     t.go(cqid, go_state::S);
                     t.r(0, 1, t.host(X), axi_resp::SLVERR);
                     t.ar(0, 2, X << 6);
                     t.aw(1, 3, X << 6, write_class::Strong);
                     t.w(1, pattern(31));
                     t.req(d2h_req::ItoMWr, kW0, X);
                     t.hrsp(h2d_rsp::GO_WritePull, kW0, 11);
                     t.data(11, X, pattern(31));
                     t.r(0, 2, Line{}, axi_resp::SLVERR);
                     t.b(1, 3);
                     t.flush_all();
                   }});

  cases.push_back({"two-line burst fails on one line while its other line has another burst's GO-Err",
                   nullptr, [](Bench &t) {
                     const uint64_t z = X + 1;
                     t.aw(1, 2, X << 6, write_class::Ownership);
                     t.w(1, pattern(32), 0xff);
                     t.req(d2h_req::RdOwn, read_cqid(X, 0), X);
                     t.aw(0, 1, X << 6, write_class::Ownership, 1);
                     t.w(0, pattern(33), 0xff, false);
                     t.w(0, pattern(34), 0xff, true);
                     t.req(d2h_req::RdOwn, read_cqid(z, 2), z);
                     t.go(read_cqid(X, 0), go_state::Err);
                     t.hdata(read_cqid(X, 0), t.host(X));
                     t.go(read_cqid(z, 2), go_state::Err);
                     t.hdata(read_cqid(z, 2), t.host(z));
                     t.req(d2h_req::RdOwn, read_cqid(X, 1), X);
                     t.go(read_cqid(X, 1), go_state::E);
                     t.hdata(read_cqid(X, 1), t.host(X));
                     t.b(0, 1, axi_resp::SLVERR);
                     t.b(1, 2, axi_resp::SLVERR);
                     Line merged = t.host(X);
                     merge_line(merged, pattern(33), 0xff);
                     t.req(d2h_req::DirtyEvict, kW0, X);
                     t.hrsp(h2d_rsp::GO_WritePull, kW0, 12);
                     t.data(12, X, merged);
                     t.flush_all();
                   }});


  // ECC and timeouts seen by the harness
  cases.push_back({"double-bit error on a cached line, hit answers SLVERR", nullptr, [](Bench &t) {
                     t.read_miss(0, 1, X, 3, go_state::E);
                     t.sb().poison_line(X, t.now());
                     t.ar(1, 2, X << 6);
                     t.r(1, 2, Line{}, axi_resp::SLVERR);
                     t.flush_all();
                   }});

  cases.push_back({"double-bit error on a dirty victim, DirtyEvict data poisoned", nullptr, [](Bench &t) {
                     dirty_line(t, X, pattern(5));
                     t.sb().poison_line(X, t.now());
                     t.req(d2h_req::DirtyEvict, kW0, X);
                     t.hrsp(h2d_rsp::GO_WritePull, kW0, 21);
                     t.data(21, X, pattern(5), kAll, false, true);
                     t.flush_all();
                   }});

  cases.push_back({"CacheFlushed orphaned, later requests allowed", nullptr, [](Bench &t) {
                     t.req(d2h_req::CacheFlushed, kCqidCacheFlushed, 0);
                     t.wait(600);
                     t.sb().cache_flushed_orphaned(t.now());
                     t.read_miss(0, 1, Y, 2, go_state::I);
                   }});

  cases.push_back({"more dirty victims than write CQIDs, each CQID used again only after it retired", nullptr,
                   [](Bench &t) {
                     constexpr int kVictims = 80;
                     auto line_of = [](int i) { return 0x5000ull + static_cast<uint64_t>(i) * 3; };
                     for (int i = 0; i < 64; ++i) {
                       dirty_line(t, line_of(i), pattern(100 + i));
                       t.req(d2h_req::DirtyEvict, kW0 + i, line_of(i));
                     }
                     // answers in reverse order free the highest CQIDs first
                     for (int i = 63; i >= 0; --i) {
                       t.hrsp(h2d_rsp::GO_WritePull, kW0 + i, 500 + i);
                       t.data(500 + i, line_of(i), pattern(100 + i));
                       if (i >= 64 - (kVictims - 64)) {
                         const int next = 64 + (63 - i);
                         dirty_line(t, line_of(next), pattern(100 + next));
                         t.req(d2h_req::DirtyEvict, kW0 + i, line_of(next));
                       }
                     }
                     for (int next = 64; next < kVictims; ++next) {
                       const uint32_t cqid = kW0 + 63 - (next - 64);
                       t.hrsp(h2d_rsp::GO_WritePull, cqid, 700 + next);
                       t.data(700 + next, line_of(next), pattern(100 + next));
                     }
                     t.flush_all();
                   }});

  cases.push_back({"DirtyEvict cancelled by SnpInv before it was issued", nullptr, [](Bench &t) {
                     dirty_line(t, X, pattern(5));
                     t.snoop(h2d_req::SnpInv, 21, X);
                     t.rsp(d2h_rsp::RspIFwdM, 21);
                     t.data(21, X, pattern(5));
                     t.flush_all();
                   }});

  cases.push_back({"unissued DirtyEvict times out, a snoop cancels it, the parked write fails", nullptr,
                   [](Bench &t) {
                     parked_on_timed_out_evict(t);
                     t.snoop(h2d_req::SnpData, 31, X);
                     t.rsp(d2h_rsp::RspIFwdM, 31);
                     t.data(31, X, pattern(7));
                     t.b(0, 3, axi_resp::SLVERR);
                     t.flush_all();
                   }});

  cases.push_back({"TIMEOUT of an evict of X while a miss of another line of its set is open", nullptr,
                   [](Bench &t) {
                     const uint64_t other = X ^ 0xF00;
                     dirty_line(t, X, pattern(9));
                     t.sb().set_timeout_tick(16, t.now());
                     t.ar(2, 4, other << 6);
                     t.wait(130);
                     t.sb().timeout_logged(kUnboundId, X, t.now());
                     t.req(d2h_req::RdAny, read_cqid(other, 5), other);
                     t.go(read_cqid(other, 5), go_state::E);
                     t.hdata(read_cqid(other, 5), t.host(other));
                     t.r(2, 4, t.host(other));
                     t.req(d2h_req::DirtyEvict, kW0, X);
                     t.hrsp(h2d_rsp::GO_WritePull, kW0, 32);
                     t.data(32, X, pattern(9));
                     t.flush_all();
                   }});

  cases.push_back({"issued ItoMWr times out, SLVERR, then its late answer", nullptr, [](Bench &t) {
                     t.sb().set_timeout_tick(16, t.now());
                     t.aw(0, 3, X << 6, write_class::Strong);
                     t.w(0, pattern(10));
                     t.req(d2h_req::ItoMWr, kW0, X);
                     t.wait(130);
                     t.sb().timeout_logged(kW0, X, t.now());
                     t.b(0, 3, axi_resp::SLVERR);
                     t.hrsp(h2d_rsp::GO_WritePull, kW0, 33);
                     t.data(33, X, pattern(10));
                     t.flush_all();
                   }});

  return cases;
}

// ILLEGAL SEQUENCES

std::vector<Case> illegal_cases() {
  std::vector<Case> cases;
  cases.push_back({"second snoop after the DirtyEvict data left forwards it again", "snoop answer not allowed",
                   [](Bench &t) {
                     dirty_line(t, X, pattern(2));
                     t.req(d2h_req::DirtyEvict, kW0, X);
                     t.snoop(h2d_req::SnpInv, 11, X);
                     t.rsp(d2h_rsp::RspIFwdM, 11);
                     t.data(11, X, pattern(2));
                     t.snoop(h2d_req::SnpInv, 13, X);
                     t.rsp(d2h_rsp::RspIFwdM, 13);
                     t.data(13, X, pattern(2));
                     t.hrsp(h2d_rsp::GO_WritePull, kW0, 12);
                     t.data(12, X, pattern(2), kAll, true);
                     t.flush_all();
                   }});

  cases.push_back({"illegal GO_WritePull_Drop retires a DirtyEvict", "is outstanding on the line", [](Bench &t) {
                     dirty_line(t, X, pattern(45));
                     t.req(d2h_req::DirtyEvict, kW0, X);
                     t.hrsp(h2d_rsp::GO_WritePull_Drop, kW0);
                     t.req(d2h_req::RdAny, read_cqid(X, 1), X);
                   }});

  cases.push_back({"illegal GO_WritePull_Drop fails a strong write", "SLVERR write with no failed request", [](Bench &t) {
                     t.aw(0, 3, X << 6, write_class::Strong);
                     t.w(0, pattern(46));
                     t.req(d2h_req::ItoMWr, kW0, X);
                     t.hrsp(h2d_rsp::GO_WritePull_Drop, kW0);
                     t.b(0, 3, axi_resp::SLVERR);
                   }});

  cases.push_back({"illegal GO_WritePull_Drop fails a read", "SLVERR read with no GO-Err", [](Bench &t) {
                     t.ar(0, 1, X << 6);
                     t.req(d2h_req::RdAny, read_cqid(X, 2), X);
                     t.hrsp(h2d_rsp::GO_WritePull_Drop, read_cqid(X, 2));
                     t.r(0, 1, Line{}, axi_resp::SLVERR);
                   }});

  const SbConfig evict_policy{false, 2, {0, 0, 0, 0}, 32};

  cases.push_back({"read returns data older than a completed write",
                   "read data differs from every value", [](Bench &t) {
                     dirty_line(t, X, pattern(1));
                     t.ar(0, 3, X << 6);
                     t.r(0, 3, initial_of(X));
                   }});

  cases.push_back({"read sees half of a write line operation", "read data differs", [](Bench &t) {
                     dirty_line(t, X, pattern(1));
                     t.aw(1, 1, X << 6, write_class::Ownership);
                     t.ar(0, 3, X << 6);
                     t.w(1, pattern(2));
                     Line torn = pattern(1);
                     merge_line(torn, pattern(2), 0xffull);
                     t.r(0, 3, torn);
                     t.b(1, 1);
                   }});

  cases.push_back({"RdAny while CTRL.RD_SHARED is 1", "does not follow CTRL.RD_SHARED",
                   [](Bench &t) { t.read_miss(0, 1, X, 0, go_state::S, d2h_req::RdAny); },
                   SbConfig{true, 0, {0, 0, 0, 0}, 32}});

  cases.push_back({"second request on a line while one is outstanding", "is outstanding on the line",
                   [](Bench &t) {
                     t.ar(0, 1, X << 6);
                     t.ar(1, 1, X << 6);
                     t.req(d2h_req::RdAny, read_cqid(X, 0), X);
                     t.req(d2h_req::RdAny, read_cqid(X, 1), X);
                   }});

  cases.push_back({"write CQID bound to a second DirtyEvict before its first retired", "CQID reused",
                   [](Bench &t) {
                     dirty_line(t, X, pattern(2));
                     dirty_line(t, Y, pattern(3));
                     t.req(d2h_req::DirtyEvict, kW0 + 5, X);
                     t.req(d2h_req::DirtyEvict, kW0 + 5, Y);
                   }});

  cases.push_back({"CQID reused while outstanding", "CQID reused", [](Bench &t) {
                     t.ar(0, 1, X << 6);
                     t.ar(1, 1, (X + 4) << 6);
                     t.req(d2h_req::RdAny, read_cqid(X, 0), X);
                     t.req(d2h_req::RdAny, read_cqid(X, 0), X + 4);
                   }});

  cases.push_back({"read CQID from the wrong bank", "outside its range or bank", [](Bench &t) {
                     t.ar(0, 1, X << 6);
                     t.req(d2h_req::RdAny, ((bank_of(X) + 1) & 3) << 6, X);
                   }});

  cases.push_back({"DirtyEvict of a line held S", "DirtyEvict for a line held S", [](Bench &t) {
                     t.read_miss(0, 1, X, 0, go_state::S);
                     t.req(d2h_req::DirtyEvict, kW0, X);
                   }});

  cases.push_back({"CleanEvict while the clean victim policy is silent", "does not follow CTRL.CLEAN_VICTIM",
                   [](Bench &t) {
                     t.read_miss(0, 1, X, 0, go_state::S);
                     t.req(d2h_req::CleanEvict, kW0, X);
                   }});

  cases.push_back({"SnpInv on an M line answered RspIHitI", "snoop answer not allowed",
                   [](Bench &t) {
                     dirty_line(t, X, pattern(1));
                     t.snoop(h2d_req::SnpInv, 4, X);
                     t.rsp(d2h_rsp::RspIHitI, 4);
                   }});

  cases.push_back({"Bogus 0 after the data left on a snoop", "Bogus 0 after the line's data left",
                   [](Bench &t) {
                     dirty_line(t, X, pattern(2));
                     t.req(d2h_req::DirtyEvict, kW0, X);
                     t.snoop(h2d_req::SnpInv, 11, X);
                     t.rsp(d2h_rsp::RspIFwdM, 11);
                     t.data(11, X, pattern(2));
                     t.hrsp(h2d_rsp::GO_WritePull, kW0, 12);
                     t.data(12, X, pattern(2));
                   }});

  cases.push_back({"Bogus 1 with no snoop in between", "Bogus 1 although no data left",
                   [](Bench &t) {
                     dirty_line(t, X, pattern(2));
                     t.req(d2h_req::DirtyEvict, kW0, X);
                     t.hrsp(h2d_rsp::GO_WritePull, kW0, 12);
                     t.data(12, X, pattern(2), kAll, true);
                   }});

  cases.push_back({"D2H Data for an unknown UQID", "no pull or snoop owed",
                   [](Bench &t) { t.data(99, X, pattern(1)); }});

  cases.push_back({"WrInv pull with the wrong byte enables", "wrong byte enables", [](Bench &t) {
                     t.aw(3, 9, X << 6, write_class::Strong);
                     t.w(3, pattern(8), 0xffull);
                     t.req(d2h_req::WrInv, kW0, X);
                     t.hrsp(h2d_rsp::GO_WritePull, kW0, 30);
                     t.data(30, X, pattern(8), kAll);
                   }});

  cases.push_back({"SLVERR read with no cause", "SLVERR read with no GO-Err", [](Bench &t) {
                     t.read_miss(0, 1, X, 0, go_state::S);
                     t.ar(0, 2, X << 6);
                     t.r(0, 2, Line{}, axi_resp::SLVERR);
                   }});

  cases.push_back({"read accepted while the link is down returns OKAY",
                   "while the link was not active returned OKAY", [](Bench &t) {
                     t.sb().link_down(t.now() + 1);
                     t.wait(20);
                     t.ar(0, 1, X << 6);
                     t.r(0, 1, initial_of(X));
                   }});

  cases.push_back({"R of two bursts on one ID swapped", "read data differs", [](Bench &t) {
                     dirty_line(t, X, pattern(3));
                     t.read_miss(0, 0, Y, 1, go_state::S);
                     t.ar(2, 4, X << 6);
                     t.ar(2, 4, Y << 6);
                     t.r(2, 4, initial_of(Y));
                     t.r(2, 4, pattern(3));
                   }});

  cases.push_back({"RLAST on the wrong beat", "RLAST on the wrong beat", [](Bench &t) {
                     t.read_miss(0, 0, X, 1, go_state::S);
                     t.ar(2, 4, X << 6, 1);
                     t.r(2, 4, initial_of(X), axi_resp::OKAY, true);
                   }});

  cases.push_back({"weak write B before its ExtCmp", "before the line operation completed",
                   [](Bench &t) {
                     t.aw(0, 4, X << 6, write_class::Weak);
                     t.w(0, pattern(7));
                     t.req(d2h_req::WOWrInvF, kW0, X);
                     t.hrsp(h2d_rsp::Fast_GO_WritePull, kW0, 20);
                     t.data(20, X, pattern(7));
                     t.b(0, 4);
                   }});

  cases.push_back({"ordered write completes ahead of the weak write's ExtCmp",
                   "ordered write completed before", [](Bench &t) {
                     t.aw(0, 1, X << 6, write_class::Weak);
                     t.w(0, pattern(9));
                     t.req(d2h_req::WOWrInvF, kW0, X);
                     t.hrsp(h2d_rsp::Fast_GO_WritePull, kW0, 40);
                     t.aw(0, 2, Y << 6, write_class::Strong);
                     t.w(0, pattern(10));
                     t.req(d2h_req::ItoMWr, kW1, Y);
                     t.hrsp(h2d_rsp::GO_WritePull, kW1, 41);
                     t.b(0, 2);
                   },
                   SbConfig{false, 0, {0x0004, 0, 0, 0}, 32}});

  cases.push_back({"dirty line never written back", "dirty line still in the block",
                   [](Bench &t) {
                     t.read_miss(0, 1, X, 0, go_state::M);
                     t.own_write(1, 2, X, pattern(4));
                   }});

  cases.push_back({"more weak writes than WEAK_WRITE_CAP", "WEAK_WRITE_CAP", [](Bench &t) {
                     for (uint32_t i = 0; i < 3; ++i) {
                       t.aw(0, i, (X + i) << 6, write_class::Weak);
                       t.w(0, pattern(i));
                       t.req(d2h_req::WOWrInvF, kW0 + i, X + i);
                     }
                   },
                   SbConfig{false, 0, {0, 0, 0, 0}, 2}});

  cases.push_back({"D2H Req while the link is down", "while the link is not active",
                   [](Bench &t) {
                     t.sb().link_down(t.now() + 1);
                     t.wait(20);
                     t.req(d2h_req::RdAny, read_cqid(X, 0), X);
                   }});

  cases.push_back({"write pull data differs from the AXI write", "differs from its AXI write",
                   [](Bench &t) {
                     t.aw(0, 4, X << 6, write_class::Strong);
                     t.w(0, pattern(7));
                     t.req(d2h_req::ItoMWr, kW0, X);
                     t.hrsp(h2d_rsp::GO_WritePull, kW0, 20);
                     t.data(20, X, pattern(8));
                   }});

  cases.push_back({"snoop data ahead of a RspIHitSE answer", "forwards nothing", [](Bench &t) {
                     t.read_miss(0, 1, X, 0, go_state::E);
                     t.snoop(h2d_req::SnpInv, 4, X);
                     t.data(4, X, initial_of(X));
                     t.rsp(d2h_rsp::RspIHitSE, 4);
                   }});

  cases.push_back({"snoop data after a RspIHitSE answer", "no pull or snoop owed", [](Bench &t) {
                     t.read_miss(0, 1, X, 0, go_state::E);
                     t.snoop(h2d_req::SnpInv, 4, X);
                     t.rsp(d2h_rsp::RspIHitSE, 4);
                     t.data(4, X, initial_of(X));
                   }});

  cases.push_back({"RspIFwdM from a line held S", "snoop answer not allowed", [](Bench &t) {
                     t.read_miss(0, 1, X, 0, go_state::S);
                     t.snoop(h2d_req::SnpInv, 4, X);
                     t.data(4, X, initial_of(X));
                     t.rsp(d2h_rsp::RspIFwdM, 4);
                   }});

  cases.push_back({"RspSFwdM, then a DirtyEvict of the same data", "snoop answer not allowed",
                   [](Bench &t) {
                     dirty_line(t, X, pattern(3));
                     t.snoop(h2d_req::SnpData, 4, X);
                     t.req(d2h_req::DirtyEvict, kW0, X);
                     t.data(4, X, pattern(3));
                     t.rsp(d2h_rsp::RspSFwdM, 4);
                   }});

  cases.push_back({"D2H Rsp for a UQID with no snoop", "no snoop waiting",
                   [](Bench &t) { t.rsp(d2h_rsp::RspIHitI, 17); }});

  cases.push_back({"DirtyEvict data older than the last write", "data differs from every value",
                   [](Bench &t) {
                     dirty_line(t, X, pattern(5));
                     t.req(d2h_req::DirtyEvict, kW0, X);
                     t.hrsp(h2d_rsp::GO_WritePull, kW0, 12);
                     t.data(12, X, initial_of(X));
                   }});

  cases.push_back({"ownership write OKAY on an S line without RdOwn",
                   "ownership write completed OKAY on a line held I/S", [](Bench &t) {
                     t.read_miss(0, 1, X, 0, go_state::S);
                     t.own_write(1, 2, X, pattern(6));
                   }});

  cases.push_back({"RdOwn for a full-line ownership write", "no AXI line operation of that class",
                   [](Bench &t) {
                     t.aw(0, 1, X << 6, write_class::Ownership);
                     t.w(0, pattern(6));
                     t.req(d2h_req::RdOwn, read_cqid(X, 0), X);
                   }});

  cases.push_back({"D2H Req between CacheFlushed and its GO-I", "between CacheFlushed",
                   [](Bench &t) {
                     t.ar(0, 1, X << 6);
                     t.req(d2h_req::CacheFlushed, kCqidCacheFlushed, 0);
                     t.req(d2h_req::RdAny, read_cqid(X, 0), X);
                   }});

  cases.push_back({"CacheFlushed while a line is held M", "CacheFlushed while the line is held M",
                   [](Bench &t) {
                     t.read_miss(0, 1, X, 0, go_state::M);
                     t.flush_all();
                   }});

  cases.push_back({"host returns stale data after a write completed", "H2D Data from the host differs",
                   [](Bench &t) {
                     t.aw(0, 4, X << 6, write_class::Strong);
                     t.w(0, pattern(7));
                     t.req(d2h_req::ItoMWr, kW0, X);
                     t.hrsp(h2d_rsp::GO_WritePull, kW0, 20);
                     t.b(0, 4);
                     const uint32_t cqid = read_cqid(X, 2);
                     t.ar(1, 0, X << 6);
                     t.req(d2h_req::RdAny, cqid, X);
                     t.go(cqid, go_state::S);
                     t.hdata(cqid, initial_of(X));
                   }});

  cases.push_back({"read returns EXOKAY", "RRESP neither OKAY nor SLVERR", [](Bench &t) {
                     t.read_miss(0, 1, X, 0, go_state::S);
                     t.ar(0, 2, X << 6);
                     t.r(0, 2, initial_of(X), axi_resp::EXOKAY);
                   }});

  cases.push_back({"CleanEvict pull data with Bogus set", "Bogus 1 although no data left",
                   [](Bench &t) {
                     t.read_miss(0, 1, X, 0, go_state::E);
                     t.req(d2h_req::CleanEvict, kW0, X);
                     t.hrsp(h2d_rsp::GO_WritePull, kW0, 4);
                     t.data(4, X, initial_of(X), kAll, true);
                   },
                   evict_policy});

  cases.push_back({"silent drop of an E line while the policy sends CleanEvict",
                   "that never left", [](Bench &t) {
                     t.read_miss(0, 1, X, 0, go_state::E);
                     t.ar(0, 2, X << 6);
                     t.req(d2h_req::RdAny, read_cqid(X, 1), X);
                   },
                   evict_policy});

  cases.push_back({"read served by GO-Err returns OKAY", "read served by GO-Err returned OKAY",
                   [](Bench &t) {
                     const uint32_t cqid = read_cqid(X, 5);
                     t.ar(0, 1, X << 6);
                     t.req(d2h_req::RdAny, cqid, X);
                     t.hdata(cqid, t.host(X));
                     t.go(cqid, go_state::Err);
                     t.r(0, 1, t.host(X));
                   }});

  cases.push_back({"read returns other data than its own fill", "not the H2D Data of its own fill",
                   [](Bench &t) {
                     const uint32_t cqid = read_cqid(X, 5);
                     t.ar(0, 1, X << 6);
                     t.req(d2h_req::RdAny, cqid, X);
                     t.hdata(cqid, t.host(X));
                     t.go(cqid, go_state::I);
                     t.r(0, 1, pattern(3));
                   }});

  cases.push_back({"read of a poisoned line returns OKAY", "poisoned line returned OKAY",
                   [](Bench &t) {
                     const uint32_t cqid = read_cqid(X, 8);
                     t.ar(0, 1, X << 6);
                     t.req(d2h_req::RdAny, cqid, X);
                     t.go(cqid, go_state::E);
                     t.hdata(cqid, t.host(X), true);
                     t.r(0, 1, Line{}, axi_resp::SLVERR);
                     t.ar(1, 1, X << 6);
                     t.r(1, 1, t.host(X));
                   }});

  cases.push_back({"snoop answered before the install its GO announced", "snoop answer not allowed",
                   [](Bench &t) {
                     const uint32_t cqid = read_cqid(X, 6);
                     t.ar(0, 1, X << 6);
                     t.req(d2h_req::RdAny, cqid, X);
                     t.go(cqid, go_state::E);
                     t.snoop(h2d_req::SnpInv, 5, X);
                     t.rsp(d2h_rsp::RspIHitI, 5);
                     t.hdata(cqid, t.host(X));
                   }});

  cases.push_back({"GO_ERR_WritePull on a strong write answered OKAY",
                   "OKAY although the line operation failed", [](Bench &t) {
                     t.aw(0, 4, X << 6, write_class::Strong);
                     t.w(0, pattern(7));
                     t.req(d2h_req::ItoMWr, kW0, X);
                     t.hrsp(h2d_rsp::GO_ERR_WritePull, kW0, 20);
                     t.data(20, X, pattern(7), kAll, false, false, false);
                     t.b(0, 4);
                   }});

  cases.push_back({"ordered write completes before the weak write even issued",
                   "ordered write completed before", [](Bench &t) {
                     t.aw(0, 1, X << 6, write_class::Weak);
                     t.w(0, pattern(9));
                     t.aw(0, 2, Y << 6, write_class::Strong);
                     t.w(0, pattern(10));
                     t.req(d2h_req::ItoMWr, kW1, Y);
                     t.hrsp(h2d_rsp::GO_WritePull, kW1, 41);
                     t.b(0, 2);
                   },
                   SbConfig{false, 0, {0x0004, 0, 0, 0}, 32}});

  cases.push_back({"CleanEvictNoData while the policy asks for CleanEvict",
                   "does not follow CTRL.CLEAN_VICTIM", [](Bench &t) {
                     t.read_miss(0, 1, X, 0, go_state::S);
                     t.req(d2h_req::CleanEvictNoData, kW0, X);
                   },
                   SbConfig{false, 2, {0, 0, 0, 0}, 32}});


  cases.push_back({"poisoned cached line read with OKAY", "read of a poisoned line returned OKAY", [](Bench &t) {
                     t.read_miss(0, 1, X, 3, go_state::E);
                     t.sb().poison_line(X, t.now());
                     t.ar(1, 2, X << 6);
                     t.r(1, 2, t.host(X));
                     t.flush_all();
                   }});

  cases.push_back({"poisoned victim leaves without poison", "without poison", [](Bench &t) {
                     dirty_line(t, X, pattern(6));
                     t.sb().poison_line(X, t.now());
                     t.req(d2h_req::DirtyEvict, kW0, X);
                     t.hrsp(h2d_rsp::GO_WritePull, kW0, 22);
                     t.data(22, X, pattern(6));
                     t.flush_all();
                   }});

  cases.push_back({"request behind a CacheFlushed that is still open", "between CacheFlushed and its GO-I",
                   [](Bench &t) {
                     t.req(d2h_req::CacheFlushed, kCqidCacheFlushed, 0);
                     t.read_miss(0, 1, Y, 2, go_state::I);
                   }});

  cases.push_back({"write parked on a timed-out unissued DirtyEvict completes OKAY after a snoop cancels it",
                   "write parked on a timed-out write tracker answered OKAY", [](Bench &t) {
                     parked_on_timed_out_evict(t);
                     t.snoop(h2d_req::SnpInv, 31, X);
                     t.rsp(d2h_rsp::RspIFwdM, 31);
                     t.data(31, X, pattern(7));
                     t.req(d2h_req::ItoMWr, kW0, X);
                     t.hrsp(h2d_rsp::GO_WritePull, kW0, 40);
                     t.data(40, X, pattern(8));
                     t.b(0, 3);
                     t.flush_all();
                   }});

  cases.push_back({"SnpData after the TIMEOUT of an unissued DirtyEvict answered RspSFwdM",
                   "answered from the cache", [](Bench &t) {
                     parked_on_timed_out_evict(t);
                     t.snoop(h2d_req::SnpData, 31, X);
                     t.rsp(d2h_rsp::RspSFwdM, 31);
                     t.data(31, X, pattern(7));
                     t.b(0, 3, axi_resp::SLVERR);
                     t.flush_all();
                   }});

  cases.push_back({"TIMEOUT logged for an evict of a line that nothing can have evicted",
                   "no operation, miss or flush can have made", [](Bench &t) {
                     dirty_line(t, X, pattern(11));
                     t.sb().set_timeout_tick(16, t.now());
                     t.wait(130);
                     t.sb().timeout_logged(kUnboundId, X, t.now());
                     t.req(d2h_req::DirtyEvict, kW0, X);
                     t.hrsp(h2d_rsp::GO_WritePull, kW0, 32);
                     t.data(32, X, pattern(11));
                     t.flush_all();
                   }});

  cases.push_back({"issued ItoMWr times out and its write completes OKAY on the late answer",
                   "OKAY after the TIMEOUT of its own tracker", [](Bench &t) {
                     t.sb().set_timeout_tick(16, t.now());
                     t.aw(0, 3, X << 6, write_class::Strong);
                     t.w(0, pattern(10));
                     t.req(d2h_req::ItoMWr, kW0, X);
                     t.wait(130);
                     t.sb().timeout_logged(kW0, X, t.now());
                     t.hrsp(h2d_rsp::GO_WritePull, kW0, 33);
                     t.data(33, X, pattern(10));
                     t.b(0, 3);
                     t.flush_all();
                   }});

  return cases;
}

// TWO H2D RSP OF ONE TRACKER IN ONE CYCLE

const Verdict kTaken{true, false, false, -1};
const Verdict kPull{true, false, true, -1};
const Verdict kRetire{true, true, false, -1};
const Verdict kPullRetire{true, true, true, -1};
const Verdict kGoErrRetire{true, true, false, err_class::GoErr};
const Verdict kPullErrRetire{true, true, true, err_class::GoErrWritePull};
const Verdict kIllegal{false, false, false, err_class::IllegalMessage};
const Verdict kIllegalAfterRetire{false, false, false, err_class::IllegalMessage, true};
const Verdict kIllegalUnbound{false, false, false, err_class::IllegalMessage, false, true};

constexpr uint64_t kPartial = 0x0000ffff0000ff00ull;
constexpr uint32_t kPort = 0;
constexpr uint32_t kId = 3;
const SbConfig kCleanEvictConfig{false, clean_policy::Evict, {0, 0, 0, 0}, 32};
const SbConfig kCleanNoDataConfig{false, clean_policy::EvictNoData, {0, 0, 0, 0}, 32};

// Write of X with its request on kW0
void write_request(Bench &t, uint32_t user, uint32_t opcode, const Line &value, uint64_t strb) {
  t.aw(kPort, kId, X << 6, user);
  t.w(kPort, value, strb);
  t.req(opcode, kW0, X);
}

void wrinv(Bench &t, const Line &value) {
  write_request(t, write_class::Strong, d2h_req::WrInv, value, kPartial);
}

// Evict of X from the state a read miss leaves
void evict(Bench &t, uint32_t opcode, const Line &dirty) {
  if (opcode == d2h_req::DirtyEvict) {
    dirty_line(t, X, dirty);
  } else {
    t.read_miss(1, 1, X, 0, go_state::E);
  }
  t.req(opcode, kW0, X);
}

// The written value read back through a miss
void read_back(Bench &t) {
  t.read_miss(2, 0, X, 4, go_state::S);
  t.flush_all();
}

constexpr uint32_t kNoMessage = 7;  // outside h2d_rsp_op_e

struct WeakPair {
  const char *name;
  Rsp lane0, lane1;
  Verdict want0, want1;
  Rsp later;           // kNoMessage when nothing follows
  Verdict want_later;
  bool failed;
  uint32_t uqid;       // of the legal pull
};

std::vector<WeakPair> weak_pairs() {
  using namespace h2d_rsp;
  const Rsp none{kNoMessage};
  const Verdict unused{};
  return {
      {"Fast_GO_WritePull then ExtCmp", {Fast_GO_WritePull, 70}, {ExtCmp}, kPull, kRetire, none, unused, false, 70},
      {"ExtCmp then Fast_GO_WritePull", {ExtCmp}, {Fast_GO_WritePull, 71}, kTaken, kPullRetire, none, unused, false,
       71},
      {"ExtCmp twice", {ExtCmp}, {ExtCmp}, kTaken, kIllegal, {Fast_GO_WritePull, 72}, kPullRetire, false, 72},
      {"Fast_GO_WritePull twice", {Fast_GO_WritePull, 73}, {Fast_GO_WritePull, 74}, kPull, kIllegal, {ExtCmp},
       kRetire, false, 73},
      {"ExtCmp then GO_ERR_WritePull", {ExtCmp}, {GO_ERR_WritePull, 75}, kTaken, kPullErrRetire, none, unused, true,
       75},
      {"GO_ERR_WritePull then ExtCmp", {GO_ERR_WritePull, 76}, {ExtCmp}, kPullErrRetire, kIllegalAfterRetire, none,
       unused, true, 76},
  };
}

std::vector<Case> same_cycle_cases() {
  using namespace h2d_rsp;
  std::vector<Case> cases;

  // WRINV
  cases.push_back({"WrInv, WritePull and GO-I in one cycle, B OKAY before the pull data", nullptr, [](Bench &t) {
                     wrinv(t, pattern(60));
                     t.hrsp_pair(kW0, X, {WritePull, 50}, {GO}, kPull, kRetire);
                     t.b(kPort, kId);
                     t.data(50, X, pattern(60), kPartial);
                     read_back(t);
                   },
                   SbConfig{false, 0, {0, 0, 0, 0}, 32}, 0});

  cases.push_back({"WrInv, WritePull and GO-I in one cycle, a later GO-I is illegal and logs address 0", nullptr,
                   [](Bench &t) {
                     wrinv(t, pattern(61));
                     t.hrsp_pair(kW0, X, {WritePull, 50}, {GO}, kPull, kRetire);
                     t.data(50, X, pattern(61), kPartial);
                     t.hrsp_checked(kW0, X, {GO}, kIllegalUnbound);
                     t.b(kPort, kId);
                     read_back(t);
                   },
                   SbConfig{false, 0, {0, 0, 0, 0}, 32}, 1});

  cases.push_back({"WrInv, WritePull and GO-Err in one cycle, SLVERR and the data still pulled", nullptr,
                   [](Bench &t) {
                     wrinv(t, pattern(62));
                     t.hrsp_pair(kW0, X, {WritePull, 51}, {GO, 0, go_state::Err}, kPull, kGoErrRetire);
                     t.data(51, X, pattern(62), kPartial, false, false, false);
                     t.b(kPort, kId, axi_resp::SLVERR);
                     read_back(t);
                   },
                   SbConfig{false, 0, {0, 0, 0, 0}, 32}, 0});

  cases.push_back({"WrInv, GO-I before WritePull in one cycle, the GO is dropped and a later GO-I completes",
                   nullptr, [](Bench &t) {
                     wrinv(t, pattern(63));
                     t.hrsp_pair(kW0, X, {GO}, {WritePull, 52}, kIllegal, kPull);
                     t.data(52, X, pattern(63), kPartial);
                     t.hrsp_checked(kW0, X, {GO}, kRetire);
                     t.b(kPort, kId);
                     read_back(t);
                   },
                   SbConfig{false, 0, {0, 0, 0, 0}, 32}, 1});

  cases.push_back({"WrInv, two WritePulls in one cycle, one pull data and a later GO-I completes", nullptr,
                   [](Bench &t) {
                     wrinv(t, pattern(64));
                     t.hrsp_pair(kW0, X, {WritePull, 53}, {WritePull, 54}, kPull, kIllegal);
                     t.data(53, X, pattern(64), kPartial);
                     t.hrsp_checked(kW0, X, {GO}, kRetire);
                     t.b(kPort, kId);
                     read_back(t);
                   },
                   SbConfig{false, 0, {0, 0, 0, 0}, 32}, 1});

  cases.push_back({"WrInv, WritePull and GO_WritePull in one cycle, the GO_WritePull is dropped", nullptr,
                   [](Bench &t) {
                     wrinv(t, pattern(65));
                     t.hrsp_pair(kW0, X, {WritePull, 55}, {GO_WritePull, 56}, kPull, kIllegal);
                     t.data(55, X, pattern(65), kPartial);
                     t.hrsp_checked(kW0, X, {GO}, kRetire);
                     t.b(kPort, kId);
                     read_back(t);
                   },
                   SbConfig{false, 0, {0, 0, 0, 0}, 32}, 1});

  // DIRTYEVICT AND ITOMWR
  cases.push_back({"DirtyEvict, two GO_WritePulls in one cycle, one pull data", nullptr, [](Bench &t) {
                     evict(t, d2h_req::DirtyEvict, pattern(66));
                     t.hrsp_pair(kW0, X, {GO_WritePull, 57}, {GO_WritePull, 58}, kPullRetire,
                                 kIllegalAfterRetire);
                     t.data(57, X, pattern(66));
                     read_back(t);
                   },
                   SbConfig{false, 0, {0, 0, 0, 0}, 32}, 1});

  cases.push_back({"ItoMWr, two GO_WritePulls in one cycle, B OKAY and one pull data", nullptr, [](Bench &t) {
                     write_request(t, write_class::Strong, d2h_req::ItoMWr, pattern(67), kAll);
                     t.hrsp_pair(kW0, X, {GO_WritePull, 59}, {GO_WritePull, 60}, kPullRetire,
                                 kIllegalAfterRetire);
                     t.b(kPort, kId);
                     t.data(59, X, pattern(67));
                     read_back(t);
                   },
                   SbConfig{false, 0, {0, 0, 0, 0}, 32}, 1});

  // CLEAN EVICTS
  cases.push_back({"CleanEvict, GO_WritePull_Drop then GO_WritePull in one cycle, no data", nullptr,
                   [](Bench &t) {
                     evict(t, d2h_req::CleanEvict, Line{});
                     t.hrsp_pair(kW0, X, {GO_WritePull_Drop}, {GO_WritePull, 61}, kRetire, kIllegalAfterRetire);
                     read_back(t);
                   },
                   kCleanEvictConfig, 1});

  cases.push_back({"CleanEvict, GO_WritePull then GO_WritePull_Drop in one cycle, the data sent once", nullptr,
                   [](Bench &t) {
                     evict(t, d2h_req::CleanEvict, Line{});
                     t.hrsp_pair(kW0, X, {GO_WritePull, 62}, {GO_WritePull_Drop}, kPullRetire,
                                 kIllegalAfterRetire);
                     t.data(62, X, initial_of(X));
                     read_back(t);
                   },
                   kCleanEvictConfig, 1});

  cases.push_back({"CleanEvictNoData, two GO-I in one cycle", nullptr, [](Bench &t) {
                     evict(t, d2h_req::CleanEvictNoData, Line{});
                     t.hrsp_pair(kW0, X, {GO}, {GO}, kRetire, kIllegalAfterRetire);
                     read_back(t);
                   },
                   kCleanNoDataConfig, 1});

  // WEAK WRITES
  for (uint32_t opcode : {d2h_req::WOWrInv, d2h_req::WOWrInvF}) {
    const uint64_t strb = opcode == d2h_req::WOWrInv ? kPartial : kAll;
    uint64_t seed = 80;
    for (const WeakPair &pair : weak_pairs()) {
      const Line value = pattern(seed++);
      const int dropped = (!pair.want0.accepted) + (!pair.want1.accepted);
      cases.push_back({std::string(d2h_req_name(opcode)) + ", " + pair.name + " in one cycle", nullptr,
                       [=](Bench &t) {
                         write_request(t, write_class::Weak, opcode, value, strb);
                         t.hrsp_pair(kW0, X, pair.lane0, pair.lane1, pair.want0, pair.want1);
                         if (pair.later.opcode != kNoMessage) t.hrsp_checked(kW0, X, pair.later, pair.want_later);
                         t.data(pair.uqid, X, value, strb, false, false, !pair.failed);
                         t.b(kPort, kId, pair.failed ? axi_resp::SLVERR : axi_resp::OKAY);
                         read_back(t);
                       },
                       SbConfig{false, 0, {0, 0, 0, 0}, 32}, dropped});
    }
  }
  return cases;
}

// A block that judges the lane-1 message without the effect of lane 0
std::vector<Case> same_cycle_faults() {
  using namespace h2d_rsp;
  std::vector<Case> cases;

  cases.push_back({"WrInv, WritePull and GO-I in one cycle, the B never returned", "write never completed",
                   [](Bench &t) {
                     wrinv(t, pattern(60));
                     t.hrsp_pair(kW0, X, {WritePull, 50}, {GO}, kPull, kRetire);
                     t.data(50, X, pattern(60), kPartial);
                   }});

  cases.push_back({"WrInv, WritePull and GO-I in one cycle, the B returned after a later GO-Err",
                   "SLVERR write with no failed request", [](Bench &t) {
                     wrinv(t, pattern(60));
                     t.hrsp_pair(kW0, X, {WritePull, 50}, {GO}, kPull, kRetire);
                     t.data(50, X, pattern(60), kPartial);
                     t.hrsp_checked(kW0, X, {GO, 0, go_state::Err}, kIllegalUnbound);
                     t.b(kPort, kId, axi_resp::SLVERR);
                   }});

  cases.push_back({"WrInv, WritePull and GO-Err in one cycle, B OKAY", "OKAY although the line operation failed",
                   [](Bench &t) {
                     wrinv(t, pattern(62));
                     t.hrsp_pair(kW0, X, {WritePull, 51}, {GO, 0, go_state::Err}, kPull, kGoErrRetire);
                     t.data(51, X, pattern(62), kPartial, false, false, false);
                     t.b(kPort, kId);
                   }});

  cases.push_back({"WrInv, two WritePulls in one cycle, pull data for both", "no pull or snoop owed",
                   [](Bench &t) {
                     wrinv(t, pattern(64));
                     t.hrsp_pair(kW0, X, {WritePull, 53}, {WritePull, 54}, kPull, kIllegal);
                     t.data(53, X, pattern(64), kPartial);
                     t.data(54, X, pattern(64), kPartial);
                   }});

  cases.push_back({"WrInv, two WritePulls in one cycle, pull data with the dropped pull's UQID",
                   "pull never answered with D2H Data", [](Bench &t) {
                     wrinv(t, pattern(64));
                     t.hrsp_pair(kW0, X, {WritePull, 53}, {WritePull, 54}, kPull, kIllegal);
                     t.data(54, X, pattern(64), kPartial);
                     t.go(kW0, go_state::I);
                     t.b(kPort, kId);
                   }});

  cases.push_back({"WrInv, WritePull and GO_WritePull in one cycle, the GO_WritePull pulls again",
                   "no pull or snoop owed", [](Bench &t) {
                     wrinv(t, pattern(65));
                     t.hrsp_pair(kW0, X, {WritePull, 55}, {GO_WritePull, 56}, kPull, kIllegal);
                     t.data(55, X, pattern(65), kPartial);
                     t.data(56, X, pattern(65), kPartial);
                     t.b(kPort, kId);
                   }});

  cases.push_back({"DirtyEvict, two GO_WritePulls in one cycle, pull data for both", "no pull or snoop owed",
                   [](Bench &t) {
                     evict(t, d2h_req::DirtyEvict, pattern(66));
                     t.hrsp_pair(kW0, X, {GO_WritePull, 57}, {GO_WritePull, 58}, kPullRetire,
                                 kIllegalAfterRetire);
                     t.data(57, X, pattern(66));
                     t.data(58, X, pattern(66));
                   }});

  cases.push_back({"ItoMWr, two GO_WritePulls in one cycle, pull data for both", "no pull or snoop owed",
                   [](Bench &t) {
                     write_request(t, write_class::Strong, d2h_req::ItoMWr, pattern(67), kAll);
                     t.hrsp_pair(kW0, X, {GO_WritePull, 59}, {GO_WritePull, 60}, kPullRetire,
                                 kIllegalAfterRetire);
                     t.b(kPort, kId);
                     t.data(59, X, pattern(67));
                     t.data(60, X, pattern(67));
                   }});

  cases.push_back({"CleanEvict, GO_WritePull_Drop then GO_WritePull in one cycle, data sent",
                   "no pull or snoop owed", [](Bench &t) {
                     evict(t, d2h_req::CleanEvict, Line{});
                     t.hrsp_pair(kW0, X, {GO_WritePull_Drop}, {GO_WritePull, 61}, kRetire, kIllegalAfterRetire);
                     t.data(61, X, initial_of(X));
                   },
                   kCleanEvictConfig});

  cases.push_back({"CleanEvict, GO_WritePull then GO_WritePull_Drop in one cycle, no data",
                   "pull never answered with D2H Data", [](Bench &t) {
                     evict(t, d2h_req::CleanEvict, Line{});
                     t.hrsp_pair(kW0, X, {GO_WritePull, 62}, {GO_WritePull_Drop}, kPullRetire,
                                 kIllegalAfterRetire);
                   },
                   kCleanEvictConfig});

  for (uint32_t opcode : {d2h_req::WOWrInv, d2h_req::WOWrInvF}) {
    const std::string request = d2h_req_name(opcode);
    const uint64_t strb = opcode == d2h_req::WOWrInv ? kPartial : kAll;
    const Line value = pattern(90);
    auto start = [=](Bench &t) { write_request(t, write_class::Weak, opcode, value, strb); };

    cases.push_back({request + ", Fast_GO_WritePull then ExtCmp in one cycle, the B never returned",
                     "write never completed", [=](Bench &t) {
                       start(t);
                       t.hrsp_pair(kW0, X, {Fast_GO_WritePull, 70}, {ExtCmp}, kPull, kRetire);
                       t.data(70, X, value, strb);
                     }});

    cases.push_back({request + ", ExtCmp then Fast_GO_WritePull in one cycle, no pull data",
                     "pull never answered with D2H Data", [=](Bench &t) {
                       start(t);
                       t.hrsp_pair(kW0, X, {ExtCmp}, {Fast_GO_WritePull, 71}, kTaken, kPullRetire);
                       t.b(kPort, kId);
                     }});

    cases.push_back({request + ", ExtCmp twice in one cycle, B OKAY without Fast_GO_WritePull",
                     "B returned before the line operation completed", [=](Bench &t) {
                       start(t);
                       t.hrsp_pair(kW0, X, {ExtCmp}, {ExtCmp}, kTaken, kIllegal);
                       t.b(kPort, kId);
                       t.hrsp(Fast_GO_WritePull, kW0, 72);
                       t.data(72, X, value, strb);
                     }});

    cases.push_back({request + ", Fast_GO_WritePull twice in one cycle, pull data for both",
                     "no pull or snoop owed", [=](Bench &t) {
                       start(t);
                       t.hrsp_pair(kW0, X, {Fast_GO_WritePull, 73}, {Fast_GO_WritePull, 74}, kPull, kIllegal);
                       t.data(73, X, value, strb);
                       t.data(74, X, value, strb);
                       t.hrsp(ExtCmp, kW0);
                       t.b(kPort, kId);
                     }});

    cases.push_back({request + ", ExtCmp then GO_ERR_WritePull in one cycle, B OKAY",
                     "OKAY although the line operation failed", [=](Bench &t) {
                       start(t);
                       t.hrsp_pair(kW0, X, {ExtCmp}, {GO_ERR_WritePull, 75}, kTaken, kPullErrRetire);
                       t.data(75, X, value, strb, false, false, false);
                       t.b(kPort, kId);
                     }});

    cases.push_back({request + ", GO_ERR_WritePull then ExtCmp in one cycle, B OKAY",
                     "OKAY although the line operation failed", [=](Bench &t) {
                       start(t);
                       t.hrsp_pair(kW0, X, {GO_ERR_WritePull, 76}, {ExtCmp}, kPullErrRetire, kIllegalAfterRetire);
                       t.data(76, X, value, strb, false, false, false);
                       t.b(kPort, kId);
                     }});
  }
  return cases;
}

// Checks of the burst split against hand-worked addresses
int burst_checks() {
  int failures = 0;
  std::vector<BeatSpan> beats;
  std::vector<LineSpan> ops;
  auto expect = [&failures](bool good, const char *what) {
    if (!good) {
      printf("FAIL burst split: %s\n", what);
      ++failures;
    }
  };

  split_burst(0x1038, 3, 3, axi_burst::INCR, beats, ops);
  expect(ops.size() == 2 && ops[0].line == 0x40 && ops[0].beats == 1 && ops[1].line == 0x41 &&
             ops[1].beats == 3,
         "narrow INCR across a line");
  expect(beats[0].lanes == 0xff00000000000000ull && beats[1].lanes == 0xffull &&
             beats[3].lanes == 0xff0000ull,
         "narrow INCR lanes");

  split_burst(0x1003, 1, 6, axi_burst::INCR, beats, ops);
  expect(ops.size() == 2 && beats[0].lanes == ~0x7ull && beats[1].lanes == kAll,
         "unaligned full-width INCR");

  split_burst(0x1040, 3, 6, axi_burst::WRAP, beats, ops);
  expect(ops.size() == 4 && ops[0].line == 0x41 && ops[2].line == 0x43 && ops[3].line == 0x40,
         "WRAP of four lines");

  split_burst(0x1020, 3, 4, axi_burst::WRAP, beats, ops);
  expect(ops.size() == 1 && ops[0].beats == 4 && ops[0].lanes == kAll, "WRAP inside one line");

  split_burst(0x1030, 1, 5, axi_burst::WRAP, beats, ops);
  expect(ops.size() == 1 && beats[0].lanes == 0xffffffff00000000ull &&
             beats[1].lanes == 0xffffffffull,
         "WRAP of two halves of one line");

  split_burst(0x1004, 7, 2, axi_burst::FIXED, beats, ops);
  expect(ops.size() == 1 && ops[0].beats == 8 && ops[0].lanes == 0xf0ull, "FIXED");

  split_burst(0x1000 + 63, 2, 0, axi_burst::INCR, beats, ops);
  expect(ops.size() == 2 && beats[0].lanes == (1ull << 63) && beats[1].lanes == 1ull,
         "byte INCR across a line");
  return failures;
}

// Random write histories with known effect times: every value the line held
// inside an observation window must pass, and a byte never written must not.
int value_checks() {
  uint64_t seed = 0x1f2e3d4c5b6a7988ull;
  auto next = [&seed](uint64_t range) {
    seed ^= seed << 13;
    seed ^= seed >> 7;
    seed ^= seed << 17;
    return seed % range;
  };
  int failures = 0;
  int accepted = 0;
  int rejected = 0;

  for (int trial = 0; trial < 3000; ++trial) {
    ValueModel model([](uint64_t, uint8_t *out) { memset(out, 0x11, kLineBytes); });
    struct Truth {
      double effect;
      Line data;
      uint64_t mask;
    };
    std::vector<Truth> truth;
    const int writes = 1 + int(next(12));
    std::map<int, double> last_effect;  // per port, to keep one ID in AW order
    for (int i = 0; i < writes; ++i) {
      const uint64_t lo = 10 + next(60);
      const uint64_t hi = lo + 1 + next(40);
      const int port = int(next(3));
      double effect = lo + (next(1000) + 1) / 1001.0 * (hi - lo);
      if (last_effect.count(port) && effect <= last_effect[port]) continue;
      last_effect[port] = effect;
      Line data;
      for (auto &byte : data) byte = uint8_t(0x20 + next(0xc0));
      const uint64_t mask = next(4) == 0 ? kAll : (next(kAll) | 1);
      const uint64_t serial = model.add_write(7, data, mask, lo, port, 0, uint64_t(i));
      const bool failed = next(5) == 0;
      if (next(6)) model.complete_write(serial, hi, failed);
      if (!failed || next(2)) truth.push_back({effect, data, mask});
    }

    for (int look = 0; look < 6; ++look) {
      const uint64_t lo = next(110);
      const uint64_t hi = lo + 1 + next(30);
      const double at = lo + (next(1000) + 1) / 1001.0 * (hi - lo);
      std::vector<const Truth *> order;
      for (const auto &write : truth) {
        if (write.effect < at) order.push_back(&write);
      }
      std::sort(order.begin(), order.end(),
                [](const Truth *a, const Truth *b) { return a->effect < b->effect; });
      Line value;
      value.fill(0x11);
      for (const auto *write : order) merge_line(value, write->data, write->mask);

      if (model.observe(7, lo, hi, value, kAll).ok) {
        ++accepted;
      } else {
        ++failures;
        printf("FAIL value model: trial %d rejects the value held at %.2f in (%llu, %llu)\n",
               trial, at, (unsigned long long)lo, (unsigned long long)hi);
      }
      Line wrong = value;
      wrong[next(kLineBytes)] = 0xff;
      if (model.observe(7, lo, hi, wrong, kAll).ok) {
        ++failures;
        printf("FAIL value model: trial %d accepts a byte never written\n", trial);
      } else {
        ++rejected;
      }
    }
  }
  if (!failures) printf("pass value model: %d held values accepted, %d forged rejected\n", accepted, rejected);
  return failures;
}

// ERROR LOG
// Register predictions of the error log model for the rules of the register map and the error classes.
int log_checks() {
  int failures = 0;
  auto expect = [&failures](bool ok, const char *what) {
    if (!ok) {
      ++failures;
      printf("FAIL error log: %s\n", what);
    }
  };
  {
    ErrorLogModel log;
    log.event(err_class::EccCorrected, 10);
    const LogRegisters r = log.registers();
    expect(r.count[0] == 1 && r.irq_status == 1u && r.first_class == 0, "ECC_CORRECTED counts but loads no record");
  }
  {
    ErrorLogModel log;
    log.event(err_class::Timeout, 20, 300, false, 0x123456789ull);
    log.event(err_class::GoErr, 20, 7, false, 0x42);
    const LogRegisters r = log.registers();
    expect(r.first_class == (1u << 31 | 3u | 7u << 16), "lower class of one cycle is recorded");
    expect(r.addr_lo == static_cast<uint32_t>(0x42ull << 6) && r.addr_hi == 0, "address of the recorded class");
    log.event(err_class::EccUncorrectable, 21, 5, false, 0x99);
    expect(log.registers().first_class == r.first_class, "a later cycle keeps the record");
    log.clear_first();
    log.event(err_class::EccUncorrectable, 22, 5, false, 0x99);
    const LogRegisters again = log.registers();
    expect(again.first_class == (1u << 31 | 1u), "ECC_UNCORRECTABLE records no ID");
    expect(again.addr_lo == static_cast<uint32_t>(0x99ull << 6), "ECC_UNCORRECTABLE records the line");
    expect(again.count[7] == 1 && again.count[3] == 1 && again.count[1] == 2, "counts take every event");
    expect(again.irq_status == (1u << 1 | 1u << 3 | 1u << 7), "IRQ_STATUS has a bit per class seen");
  }
  {
    ErrorLogModel log;
    log.event(err_class::IllegalMessage, 40, 300, false, 0x55, err_source::WriteTrackers);
    log.event(err_class::IllegalMessage, 40, 12, false, 0x66, err_source::H2dInput);
    log.event(err_class::IllegalMessage, 40, 5, false, 0x77, err_source::ClflushTrackers);
    const LogRegisters r = log.registers();
    expect(r.first_class == (1u << 31 | 6u | 12u << 16) && r.addr_lo == static_cast<uint32_t>(0x66ull << 6),
           "lowest source of one class and cycle is recorded");
    log.clear_first();
    log.event(err_class::Timeout, 50, 40, false, 0x10, err_source::ClflushTrackers);
    log.event(err_class::Timeout, 50, 17, false, 0x11, err_source::ReadTrackers);
    log.event(err_class::Timeout, 51, 3, false, 0x12, err_source::H2dInput);
    log.event(err_class::GoErr, 51, 3, false, 0x12, err_source::H2dInput);
    expect(log.registers().first_class == (1u << 31 | 7u | 17u << 16), "the lowest source of the first cycle only");
    expect(log.count(err_class::IllegalMessage) == 3 && log.count(err_class::Timeout) == 3,
           "counts take every event of one cycle");
  }
  {
    ErrorLogModel log;
    log.tick_timeouts(err_source::ReadTrackers, 60,
                      {{130, true, 0x21}, {69, true, 0x22}, {71, true, 0x23}, {66, true, 0x24}});
    const LogRegisters r = log.registers();
    expect(r.first_class == (1u << 31 | 7u | 66u << 16) && r.addr_lo == static_cast<uint32_t>(0x24ull << 6),
           "read timeouts of one tick record the lowest CQID over the banks");
    expect(r.count[7] == 4, "every read timeout of the tick is counted");
    log.tick_timeouts(err_source::ReadTrackers, 70, {{3, true, 0x25}});
    expect(log.registers().first_class == r.first_class, "a later tick keeps the record");
  }
  {
    ErrorLogModel log;
    const auto order = log.tick_timeouts(err_source::WriteTrackers, 80,
                                         {{0, false, 0x31}, {301, true, 0x32}, {0, false, 0x33}, {262, true, 0x34}});
    expect(log.registers().first_class == (1u << 31 | 7u | 262u << 16), "the lowest bound write CQID is recorded");
    expect(order.size() == 4 && order[1].cqid == 301 && !order[2].bound && order[2].line == 0x31 &&
               order[3].line == 0x33,
           "bound write trackers come ahead of unbound ones, which keep the order given");
    ErrorLogModel unbound;
    unbound.tick_timeouts(err_source::WriteTrackers, 80, {{0, false, 0x33}, {0, false, 0x31}});
    const LogRegisters u = unbound.registers();
    expect(u.first_class == (1u << 31 | 7u | kUnboundId << 16) && u.addr_lo == static_cast<uint32_t>(0x33ull << 6),
           "a tick of unbound write trackers only records ID 4095");
  }
  {
    ErrorLogModel log;
    log.tick_timeouts(err_source::ClflushTrackers, 90, {{323, true, 0x41}, {321, true, 0x42}, {322, true, 0x43}});
    expect(log.registers().first_class == (1u << 31 | 7u | 321u << 16), "the lowest CLFlush CQID is recorded");
    ErrorLogModel both;
    both.tick_timeouts(err_source::ClflushTrackers, 90, {{322, true, 0x43}});
    both.event(err_class::Timeout, 90, 299, false, 0x44, err_source::WriteTrackers);
    expect(both.registers().first_class == (1u << 31 | 7u | 299u << 16),
           "a write tracker of the same cycle comes ahead of a CLFlush tracker");
  }
  {
    ErrorLogModel log;
    log.event(err_class::FlushError, 5, 9, false, 0x77);
    const LogRegisters r = log.registers();
    expect(r.first_class == (1u << 31 | 9u) && r.addr_lo == 0 && r.addr_hi == 0, "FLUSH_ERROR has no ID or address");
  }
  {
    ErrorLogModel log;
    log.event(err_class::IllegalMessage, 5, 0x3ff, true, 0);
    expect(log.registers().first_class == (1u << 31 | 6u | 1u << 8 | 0x3ffu << 16), "UQID flag of an illegal snoop");
  }
  {
    ErrorLogModel log;
    log.set_count(err_class::EccUncorrectable, kCountMax - 2);
    log.events(err_class::EccUncorrectable, 5, 30);
    expect(log.count(err_class::EccUncorrectable) == kCountMax, "ERR_COUNT saturates at 0xFFFFFFFF");
    log.clear_count(err_class::EccUncorrectable);
    log.events(err_class::EccUncorrectable, 3, 31);
    expect(log.count(err_class::EccUncorrectable) == 3, "ERR_COUNT counts again after a clear");
  }
  {
    ErrorLogModel log;
    log.orphaned(3);
    log.orphan_freed();
    expect(log.orphans() == 2, "ORPHAN_COUNT follows orphans and late answers");
    log.recovery();
    expect(log.orphans() == 0, "recovery frees every orphan");
  }
  if (!failures) printf("pass error log\n");
  return failures;
}

// SNOOP LATENCY BOUNDS
// Classes and bounds of the snoop latency section for hand-built port histories.
int snoop_bound_checks() {
  int failures = 0;
  auto expect = [&failures](bool ok, const char *what) {
    if (!ok) {
      ++failures;
      printf("FAIL snoop bound: %s\n", what);
    }
  };
  RspClock clock;
  for (uint64_t c = 0; c < 1000; ++c) clock.sample(c, c < 40 || c >= 50);
  expect(clock.counted(0, 100) == 88, "cycles without a credit and the one after them do not count");

  auto snoop = [](uint64_t line, uint64_t accept, uint64_t valid, uint32_t answer = d2h_rsp::RspIHitI) {
    SnoopRecord r;
    r.line = line;
    r.bank = bank_of(line);
    r.accept = accept;
    r.first_valid = valid;
    r.sent = valid;
    r.answer = answer;
    r.answered = true;
    return r;
  };
  auto fill = [](uint64_t line, uint64_t request, uint64_t go, uint64_t data, uint32_t state = go_state::E) {
    FillRecord f;
    f.line = line;
    f.request = request;
    f.go = go;
    f.go_state = state;
    f.data = data;
    return f;
  };
  const uint64_t x = 0x1000, y = 0x2000;
  const uint64_t lone = 27 + kRspTurn;  // waiting bound with w and v at 0
  {
    const auto on_time = judge_snoops({snoop(x, 200, 211)}, {}, clock);
    const auto late = judge_snoops({snoop(x, 200, 212)}, {}, clock);
    expect(on_time[0].cls == SnoopClass::Fast && on_time[0].fast_bound == 11 && !on_time[0].over,
           "a lone fast snoop within 11 cycles");
    expect(late[0].over, "a lone fast snoop at 12 cycles is over its bound");
  }
  {
    const std::vector<FillRecord> fills = {fill(x, 100, 150, 400)};
    const auto on_time = judge_snoops({snoop(x, 160, 410 + lone, d2h_rsp::RspIHitSE)}, fills, clock);
    const auto late = judge_snoops({snoop(x, 160, 411 + lone, d2h_rsp::RspIHitSE)}, fills, clock);
    expect(on_time[0].cls == SnoopClass::Waiting && on_time[0].wake == 410 && !on_time[0].over,
           "a snoop parked on a fill is answered within 27 + R cycles of its latest wake");
    expect(late[0].over, "a parked snoop one cycle later is over its bound");
    const std::vector<FillRecord> two = {fill(x, 100, 150, 400), fill(x + 0x100000, 100, 150, 401)};
    const auto behind = judge_snoops({snoop(x + 0x100000, 160, 451, d2h_rsp::RspIHitSE)}, two, clock);
    expect(behind[0].wake == 416, "an older fill of the bank delays the install by 5");
    const std::vector<FillRecord> same = {fill(x, 100, 150, 400), fill(x + 0x100000, 100, 150, 400)};
    const auto beside = judge_snoops({snoop(x + 0x100000, 160, 446, d2h_rsp::RspIHitSE)}, same, clock);
    expect(beside[0].wake == 415, "a fill whose last message came in the same cycle counts as ahead");
    const std::vector<FillRecord> installed = {fill(x, 100, 150, 400), fill(x + 0x100000, 100, 150, 411)};
    expect(judge_snoops({snoop(x + 0x100000, 160, 456, d2h_rsp::RspIHitSE)}, installed, clock)[0].wake == 421,
           "an older fill past its own latest install is no longer ahead");
  }
  {
    InstallOrder order;
    const InstallOrder::DueTest none = [](uint32_t, uint64_t, uint64_t) { return false; };
    const InstallOrder::DueTest all = [](uint32_t, uint64_t, uint64_t) { return true; };
    const uint64_t first = order.complete(1, 100, none);
    const uint64_t second = order.complete(1, 101, none);
    const uint64_t beside = order.complete(1, 101, none);
    const uint64_t other = order.complete(2, 101, none);
    const uint64_t third = order.complete(1, 102, all);
    expect(first == 110 && second == 116 && beside == 121 && other == 111,
           "install windows of 10 + 5 r with r the fills of the bank ahead, the same cycle's included");
    expect(third == 102 + 15 + 10 * 3, "15 + 10 r while timeout installs are due");
  }
  {
    const auto unseen = judge_snoops({snoop(x, 300, 313)}, {fill(x, 200, 305, 306)}, clock);
    expect(unseen[0].cls == SnoopClass::Either && !unseen[0].over,
           "RspIHitI with a GO-E after the accept leaves the class open");
    const auto seen = judge_snoops({snoop(x, 300, 311, d2h_rsp::RspIHitSE)}, {fill(x, 200, 305, 306)}, clock);
    expect(seen[0].cls == SnoopClass::Either, "an answer from a GO after the accept leaves the class open");
  }
  {
    const auto either =
        judge_snoops({snoop(x, 502, 515 + lone, d2h_rsp::RspIHitSE)}, {fill(x, 400, 500, 505)}, clock);
    expect(either[0].cls == SnoopClass::Either && either[0].fast_seen > either[0].fast_bound && !either[0].over,
           "a snoop just after the fill's data may take the waiting bound");
  }
  {
    const auto three = judge_snoops({snoop(x, 600, 611), snoop(y, 601, 612), snoop(x, 602, 615)}, {}, clock);
    expect(three[2].k == 2 && three[2].n == (bank_of(x) == bank_of(y) ? 2u : 1u) && !three[2].over,
           "snoops ahead of a fast snoop widen its bound");
    const auto two = judge_snoops({snoop(x, 700, 705), snoop(x, 708, 720)}, {}, clock);
    expect(two[1].k == 0 && two[1].over, "a snoop answered before the accept is not ahead");
  }
  {
    const uint32_t bank = static_cast<uint32_t>(bank_of(x));
    const std::vector<FillRecord> fills = {fill(x, 100, 150, 400)};
    const std::vector<SnoopRecord> parked = {snoop(x, 160, 415 + lone, d2h_rsp::RspIHitSE)};
    const auto due = judge_snoops(parked, fills, clock, {{bank, 380, 405}});
    const auto plain = judge_snoops(parked, fills, clock, {});
    expect(due[0].wake == 415 && !due[0].over, "a timeout install due in the window widens it to 15 cycles");
    expect(plain[0].wake == 410 && plain[0].over, "without timeout installs the window stays 10 cycles");
    expect(judge_snoops(parked, fills, clock, {{bank, 300, 399}})[0].wake == 410,
           "timeout installs done before the last message leave the window");
    expect(judge_snoops(parked, fills, clock, {{bank, 411, 500}})[0].wake == 410,
           "timeout installs due after the plain window leave it");
    expect(judge_snoops(parked, fills, clock, {{(bank + 1) & 3, 380, 405}})[0].wake == 410,
           "timeout installs of another bank leave the window");
    const std::vector<FillRecord> two = {fill(x, 100, 150, 400), fill(x + 0x100000, 100, 150, 401)};
    const auto behind = judge_snoops({snoop(x + 0x100000, 160, 461, d2h_rsp::RspIHitSE)}, two, clock,
                                     {{bank, 380, kNever}});
    expect(behind[0].wake == 426, "an older fill of the bank delays the install by 10 while timeouts are due");
  }

  // WAITING TURNS AT D2H RSP
  auto in_bank = [](uint32_t bank, uint64_t index) { return ((index + 1) << 20) | bank; };
  {
    // five parked snoops of bank 2 go out while a fast snoop of bank 0 waits behind 2 R fast snoops of bank 1
    const uint32_t k = 2 * kRspTurn;
    const uint64_t accept = 800;
    std::vector<FillRecord> fills;
    std::vector<SnoopRecord> snoops;
    for (uint64_t i = 0; i < 5; ++i) {
      fills.push_back(fill(in_bank(2, i), 100, 150, 400));
      snoops.push_back(snoop(in_bank(2, i), 160 + i, accept + 1 + i, d2h_rsp::RspIHitSE));
    }
    for (uint32_t i = 0; i < k; ++i) snoops.push_back(snoop(in_bank(1, i), accept - k + i, accept + 100 + i));
    const uint64_t bound = 7 + k + 4 + 3;
    snoops.push_back(snoop(in_bank(0, 0), accept, accept + bound));
    const auto on_time = judge_snoops(snoops, fills, clock);
    snoops.back().first_valid = snoops.back().sent = accept + bound + 1;
    const auto late = judge_snoops(snoops, fills, clock);
    const SnoopVerdict &v = on_time.back();
    expect(v.cls == SnoopClass::Fast && v.k == k && v.n == 0 && v.t == 0 && v.u == 3,
           "waiting turns while a fast snoop waits are capped at 1 + floor(k / R)");
    expect(v.fast_bound == bound && !v.over && late.back().over,
           "each waiting turn adds one cycle to the fast bound");
    for (size_t i = 0; i < 5; ++i)
      expect(on_time[i].cls == SnoopClass::Waiting, "a snoop accepted after its fill's GO parks");
  }
  {
    // three parked snoops of bank 3 go out after the wake of one of bank 1
    const uint64_t woken = in_bank(1, 7);
    std::vector<FillRecord> fills = {fill(woken, 100, 150, 400)};
    std::vector<SnoopRecord> snoops = {snoop(woken, 160, 0, d2h_rsp::RspIHitSE)};
    for (uint64_t i = 0; i < 3; ++i) {
      fills.push_back(fill(in_bank(3, i), 100, 150, 400));
      snoops.push_back(snoop(in_bank(3, i), 161 + i, 420 + i, d2h_rsp::RspIHitSE));
    }
    const uint64_t bound = lone + 3 * (kRspTurn + 1);
    snoops[0].first_valid = snoops[0].sent = 410 + bound;
    const auto on_time = judge_snoops(snoops, fills, clock);
    snoops[0].first_valid = snoops[0].sent = 410 + bound + 1;
    const auto late = judge_snoops(snoops, fills, clock);
    const SnoopVerdict &v = on_time[0];
    expect(v.cls == SnoopClass::Waiting && v.wake == 410 && v.w == 0 && v.v == 3,
           "waiting responses sent after the wake count as turns");
    expect(v.wait_bound == bound && !v.over && late[0].over, "each waiting turn takes R + 1 counted cycles");
  }
  {
    // S0 keeps its own turn of 8 new snoops whatever R is
    const uint64_t accept = 900;
    std::vector<FillRecord> fills;
    std::vector<SnoopRecord> snoops;
    for (uint64_t i = 0; i < 4; ++i) {
      fills.push_back(fill(in_bank(0, 20 + i), 100, 150, 400));
      snoops.push_back(snoop(in_bank(0, 20 + i), 160 + i, accept + 1 + i, d2h_rsp::RspIHitSE));
    }
    for (uint32_t i = 0; i < 9; ++i) snoops.push_back(snoop(in_bank(0, 30 + i), accept - 9 + i, accept + 60 + i));
    snoops.push_back(snoop(in_bank(0, 40), accept, accept + 50));
    const SnoopVerdict v = judge_snoops(snoops, fills, clock).back();
    expect(v.n == 9 && v.t == 2, "woken snoops taken in S0 are capped at 1 + floor(n / 8)");
  }
  if (!failures) printf("pass snoop bounds\n");
  return failures;
}

// READ TIMEOUT BOUNDS
// Tick periods with the ticks stopped and started, trackers sharing a tick, R order within an ID and a busy port.
int timeout_bound_checks() {
  int failures = 0;
  auto expect = [&failures](bool ok, const char *what) {
    if (!ok) {
      ++failures;
      printf("FAIL timeout bound: %s\n", what);
    }
  };
  TickHistory ticks;
  ticks.set(1000, 64);
  ticks.set(5000, 0);
  expect(ticks.after_periods(100, 8) == 1512, "ages hold while the tick is 0");
  expect(ticks.after_periods(2000, 7) == 2448, "seven periods of 64 cycles");
  expect(ticks.after_periods(4900, 8) == kNever, "no timeout once the ticks stop");
  expect(ticks.periods_between(900, 1032) == 0.5, "half a period");

  auto tracker = [](uint32_t bank, int port, uint32_t id, uint64_t accept, uint64_t valid, uint64_t answer) {
    ReadTimeout t;
    t.bank = bank;
    t.port = port;
    t.id = id;
    t.accept = accept;
    t.valid = valid;
    t.answer = answer;
    return t;
  };
  const uint64_t three = 1512 + 16 + 2 * 14;
  {
    const auto v = judge_read_timeouts({tracker(1, 0, 0, 100, 120, three), tracker(1, 1, 0, 110, 130, three + 1),
                                        tracker(1, 2, 0, 400, 420, 1000 + 448), tracker(2, 3, 0, 100, 120, 1528)},
                                       ticks, {});
    expect(v[0].sharing == 3 && v[0].latest == three && !v[0].late, "three trackers of a bank on one tick");
    expect(v[1].late, "an SLVERR a cycle past the bound is late");
    expect(v[2].early == false && v[3].sharing == 1 && !v[3].late, "a lone tracker of another bank");
    const auto early = judge_read_timeouts({tracker(1, 0, 0, 100, 120, 1447)}, ticks, {});
    expect(early[0].early, "an SLVERR before 7 periods is early");
  }
  {
    TickHistory running;
    running.set(0, 64);
    const auto apart = judge_read_timeouts({tracker(0, 0, 0, 100, 110, 0), tracker(0, 1, 0, 150, 160, 0),
                                            tracker(0, 2, 0, 200, 210, 0)}, running, {});
    expect(apart[0].sharing == 2 && apart[1].sharing == 3 && apart[2].sharing == 2,
           "trackers a whole period apart cannot share a tick");
  }
  {
    const auto order = judge_read_timeouts({tracker(1, 0, 5, 100, 120, 2000), tracker(1, 0, 5, 101, 121, 2001)},
                                           ticks, {});
    expect(!order[1].late && order[1].due == 2001, "R order within an ID moves the bound on");
    const std::vector<std::vector<uint64_t>> beats = {{1542, 1543, 1544, 1545}};
    const auto busy = judge_read_timeouts({tracker(1, 0, 5, 100, 120, 1545), tracker(1, 0, 6, 100, 120, 0)}, ticks,
                                          beats);
    expect(!busy[0].late && busy[1].late, "R beats of other reads fill the port, a missing SLVERR is late");
  }
  if (!failures) printf("pass timeout bounds\n");
  return failures;
}

}  // namespace

int main() {
  const int burst_failures = burst_checks();
  const int value_failures = value_checks();
  const int log_failures = log_checks();
  const int snoop_failures = snoop_bound_checks();
  const int timeout_failures = timeout_bound_checks();
  int failures = (burst_failures != 0) + (value_failures != 0) + (log_failures != 0) + (snoop_failures != 0) +
                 (timeout_failures != 0);
  int run = 5;
  if (!burst_failures) printf("pass burst split\n");

  std::vector<Case> legal = legal_cases();
  for (auto &test : same_cycle_cases()) legal.push_back(test);
  for (auto &test : legal) {
    Bench bench(test.config);
    test.body(bench);
    const int errors = bench.finish();
    const uint64_t dropped = bench.sb().counters().host_anomalies;
    ++run;
    if (errors || bench.misses()) {
      ++failures;
      printf("FAIL legal: %s: %d errors, %d self-test misses\n%s", test.name.c_str(), errors, bench.misses(),
             bench.log_text().c_str());
    } else if (test.anomalies >= 0 && dropped != uint64_t(test.anomalies)) {
      ++failures;
      printf("FAIL legal: %s: %llu host messages dropped, expected %d\n%s", test.name.c_str(),
             (unsigned long long)dropped, test.anomalies, bench.log_text().c_str());
    } else {
      printf("pass legal: %s\n", test.name.c_str());
    }
  }

  std::vector<Case> illegal = illegal_cases();
  for (auto &test : same_cycle_faults()) illegal.push_back(test);
  for (auto &test : illegal) {
    Bench bench(test.config);
    test.body(bench);
    bench.finish();
    ++run;
    const std::string log = bench.log_text();
    if (bench.misses()) {
      ++failures;
      printf("FAIL illegal: %s: %d self-test misses\n%s", test.name.c_str(), bench.misses(), log.c_str());
    } else if (bench.sb().errors() == 0) {
      ++failures;
      printf("FAIL illegal: %s: not flagged\n", test.name.c_str());
    } else if (log.find(test.expect) == std::string::npos) {
      ++failures;
      printf("FAIL illegal: %s: flagged, but not with \"%s\"\n%s", test.name.c_str(), test.expect,
             log.c_str());
    } else {
      printf("pass illegal: %s\n", test.name.c_str());
    }
  }

  printf("model: %d passed, %d failed\n", run - failures, failures);
  return failures ? 1 : 0;
}
