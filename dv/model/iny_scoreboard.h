#ifndef INY_SCOREBOARD_H
#define INY_SCOREBOARD_H

#include <cstdint>
#include <cstdio>
#include <functional>
#include <memory>

// ENCODINGS (iny_pkg)
namespace iny {

namespace d2h_req {
enum : uint32_t {
  RdShared = 0,
  RdAny = 1,
  RdOwn = 2,
  RdOwnNoData = 3,
  DirtyEvict = 4,
  CleanEvict = 5,
  CleanEvictNoData = 6,
  WrInv = 7,
  ItoMWr = 8,
  WOWrInv = 9,
  WOWrInvF = 10,
  CLFlush = 11,
  CacheFlushed = 12,
};
}

namespace d2h_rsp {
enum : uint32_t {
  RspIHitI = 0,
  RspVHitV = 1,
  RspIHitSE = 2,
  RspSHitSE = 3,
  RspSFwdM = 4,
  RspIFwdM = 5,
};
}

namespace h2d_req {
enum : uint32_t { SnpData = 0, SnpInv = 1, SnpCur = 2 };
}

namespace h2d_rsp {
enum : uint32_t {
  GO = 0,
  WritePull = 1,
  GO_WritePull = 2,
  GO_WritePull_Drop = 3,
  GO_ERR_WritePull = 4,
  Fast_GO_WritePull = 5,
  ExtCmp = 6,
};
}

namespace go_state {
enum : uint32_t { I = 0, S = 1, E = 2, M = 3, Err = 4 };
}

namespace write_class {
enum : uint32_t { Ownership = 0, Weak = 1, Strong = 2, Flush = 3 };
}

namespace clean_policy {
enum : int { Silent = 0, EvictNoData = 1, Evict = 2 };
}

namespace axi_resp {
enum : uint32_t { OKAY = 0, EXOKAY = 1, SLVERR = 2, DECERR = 3 };
}

namespace axi_burst {
enum : uint32_t { FIXED = 0, INCR = 1, WRAP = 2 };
}

// CQID map
constexpr uint32_t kCqidReadEnd = 256;
constexpr uint32_t kCqidWriteBase = 256;
constexpr uint32_t kCqidClflushBase = 320;
constexpr uint32_t kCqidCacheFlushed = 324;

}  // namespace iny

// HANDSHAKE RECORDS
struct AxiAr {
  int port;
  uint32_t id;
  uint64_t addr;  // byte address
  uint32_t len, size, burst;
  bool lock;
  uint64_t cycle;
};

struct AxiAw {
  int port;
  uint32_t id;
  uint64_t addr;
  uint32_t len, size, burst;
  bool lock;
  uint64_t cycle;
  uint32_t user;  // write class
};

struct AxiW {
  int port;
  uint8_t data[64];
  uint64_t strb;
  bool last;
  uint64_t cycle;
};

struct AxiR {
  int port;
  uint32_t id;
  uint8_t data[64];
  uint32_t resp;
  bool last;
  uint64_t cycle;
};

struct AxiB {
  int port;
  uint32_t id;
  uint32_t resp;
  uint64_t cycle;
};

struct D2hReq {
  int lane;
  uint32_t opcode;
  uint32_t cqid;
  uint64_t line;  // address bits [51:6]
  uint64_t cycle;
};

struct D2hRsp {
  uint32_t opcode;
  uint32_t uqid;
  uint64_t cycle;
};

struct D2hData {
  uint32_t uqid;
  uint8_t data[64];
  uint64_t byte_en;
  bool bogus, poison;
  uint64_t cycle;
};

struct H2dReq {
  uint32_t opcode;
  uint32_t uqid;
  uint64_t line;
  uint64_t cycle;
};

struct H2dRsp {
  int lane;
  uint32_t opcode;
  uint32_t cqid;
  uint32_t go_state;
  uint32_t uqid;
  uint64_t cycle;
};

struct H2dData {
  uint32_t cqid;
  uint8_t data[64];
  bool poison;
  uint64_t cycle;
};

// Field meanings follow CTRL, WEAK_WRITE_CAP and ORDERED_ID<p>.
struct SbConfig {
  bool rd_shared;
  int clean_policy;
  uint16_t ordered_mask[4];
  int weak_write_cap;
};

struct SbCounters {
  uint64_t read_lines;      // AXI read lines checked against the model
  uint64_t read_errors;     // read lines returned with SLVERR
  uint64_t write_lines;     // AXI write lines completed
  uint64_t write_errors;    // write bursts completed with SLVERR
  uint64_t d2h_requests;
  uint64_t d2h_responses;
  uint64_t d2h_data;
  uint64_t bogus_data;
  uint64_t snoops;
  uint64_t host_anomalies;  // H2D messages the block is specified to drop
};

// How the block must take one H2D Rsp
struct RspVerdict {
  bool accepted = false;
  bool retired = false;      // the tracker was freed by it
  bool pull = false;         // D2H Data owed with its UQID
  int error_class = -1;      // err_class it logs, -1 for none
  uint64_t line = 0;         // line it logs
  bool line_either = false;  // address 0 is also correct
};

namespace iny {
class ScoreboardCore;
}

class Scoreboard {
 public:
  using LineSource = std::function<void(uint64_t line, uint8_t *out)>;

  Scoreboard(const SbConfig &config, LineSource initial_line);
  ~Scoreboard();
  Scoreboard(const Scoreboard &) = delete;
  Scoreboard &operator=(const Scoreboard &) = delete;

  // AXI handshakes
  void ar(const AxiAr &beat);
  void aw(const AxiAw &beat);
  void w(const AxiW &beat);
  void r(const AxiR &beat);
  void b(const AxiB &beat);

  // Link handshakes, one call per lane, lane 0 first
  void d2h_req(const D2hReq &message);
  void d2h_rsp(const D2hRsp &message);
  void d2h_data(const D2hData &message);
  void h2d_req(const H2dReq &message);
  void h2d_rsp(const H2dRsp &message);
  void h2d_data(const H2dData &message);
  const RspVerdict &last_rsp() const;  // verdict on the last h2d_rsp call

  // Reset and link
  void reset_asserted(uint64_t cycle);
  void reset_released(uint64_t cycle);  // rst_n back high
  void link_active(uint64_t cycle);     // rising edge of link_up after recovery began
  void link_down(uint64_t cycle);       // falling edge of link_up while active

  // CSR changes take effect at the given cycle.
  void set_config(const SbConfig &config, uint64_t cycle);
  void set_alloc_enable(bool enable, uint64_t cycle);
  void set_timeout_tick(uint32_t tick, uint64_t cycle);

  // A double-bit error injected into the stored copy of a held line poisons it from this cycle.
  void poison_line(uint64_t line, uint64_t cycle);

  // A timed-out CacheFlushed ends the flush, so requests may follow it before any GO-I.
  void cache_flushed_orphaned(uint64_t cycle);

  // The error log took the TIMEOUT of the tracker of `line` in `cycle`. id is the CQID it logged, 4095 for a
  // write tracker that held none. Operations parked on that tracker are judged at the final check.
  void timeout_logged(uint32_t id, uint64_t line, uint64_t cycle);

  // A whole-cache flush was started by a write of FLUSH_CTRL.START taking effect in this cycle.
  void flush_started(uint64_t cycle);

  // End of test, after the drain and a whole-cache flush
  void final_check(LineSource host_line);

  int errors() const;
  const SbCounters &counters() const;
  void report(FILE *out) const;

  // Mismatches are printed to log as they happen, up to limit lines.
  void set_log(FILE *log, int limit);

  // Prints every event of one line (address bits [51:6]) to log.
  void trace_line(uint64_t line);

 private:
  std::unique_ptr<iny::ScoreboardCore> core_;
};

#endif
