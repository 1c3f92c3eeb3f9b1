#ifndef INY_DIR_COMMON_H
#define INY_DIR_COMMON_H

#include <array>
#include <cstdint>
#include <deque>
#include <functional>
#include <map>
#include <optional>
#include <set>
#include <string>
#include <vector>

#include "iny_bench.h"
#include "iny_dcoh_regs.h"
#include "iny_log_model.h"
#include "iny_traffic.h"

// CSR ACCESS
bool csr_write(Bench &b, uint32_t addr, uint32_t data, uint8_t strb = 0xF);
uint32_t csr_read(Bench &b, uint32_t addr);
void set_tick(Bench &b, uint32_t tick);

// ERROR LOG
// The registers are compared with the error-log model, and a difference is reported under the test's name.
iny::LogRegisters read_log(Bench &b);
void print_log(const char *test, const char *name, const iny::LogRegisters &r);
bool expect_log(Bench &b, const char *test, const iny::ErrorLogModel &model, const char *when);
void clear_log(Bench &b, iny::ErrorLogModel &model);

namespace directed {

// name of the running test, set by begin
extern const char *g_test;

#define FAIL(b, ...) errors().fail((b).cycle(), directed::g_test, __VA_ARGS__)

inline unsigned long long ull(uint64_t v) { return static_cast<unsigned long long>(v); }
inline long long sll(int64_t v) { return static_cast<long long>(v); }

// TIMING
constexpr uint64_t kAnswerSlack = 64;  // from a timeout to its AXI answer, B and R backpressure included
constexpr uint64_t kAtOnce = 200;      // answers given without a D2H message
constexpr uint64_t kEitherBefore = 2;  // bursts from A-2 to A+1 around activation may take either outcome

// HOST SETUP
// Knobs left empty keep the value the scenario gave them.
struct HostSetup {
  double lat_ns = 100.0;  // unless the command line sets a latency
  int data_jitter = 4;
  std::optional<double> go_m;
  std::optional<double> clean_drop;
  std::optional<double> req_ready;
  std::optional<double> rsp_two_lanes;
  std::optional<int> req_depth;
  std::optional<int> rsp_depth;
  std::optional<int> go_delay;
  std::optional<int> data_delay;
  bool exact_writes = false;         // ExtCmp never first and WrInv never split
  bool answer_behind_snoop = false;
};

// GO-I and GO-S are never chosen, and the host records every message.
void setup_host(Bench &b, const HostSetup &setup);

extern const HostSetup kPlainHost;
extern const HostSetup kDropHost;       // half the clean lines dropped
extern const HostSetup kCleanHost;      // no GO-M and no clean drops
extern const HostSetup kExactHost;      // clean, with exact write answers
extern const HostSetup kReadyHost;      // no GO-M and D2H Req always ready
extern const HostSetup kRspCreditHost;  // four D2H Rsp credits
extern const HostSetup kWindowHost;     // 30 ns, two H2D Rsp lanes and answers queued behind snoops

// SETTINGS
// The register and the scoreboard's copy change together.
void set_weak_cap(Bench &b, int cap);
void set_ordered(Bench &b, int port, uint16_t mask);
void make_illegal(Bench &b);

// AXI OPERATIONS
// One record per burst, with the worst response, the data of its last R beat and its beat counts.
struct Op {
  bool write = false;
  int port = 0;
  uint8_t id = 0;
  uint64_t line = 0;  // line of the first beat
  int beats = 1;
  uint64_t accept = 0;
  bool answered = false;
  uint64_t answer = 0;
  uint32_t resp = 0;
  int okay_beats = 0;
  int slverr_beats = 0;
  bool zero = true;  // every R beat carried zero data
  uint8_t data[kLineBytes] = {};
};

class OpProbe {
 public:
  void attach(Bench &b);
  static void detach(Bench &b);

  // the first operation of the line from the given index on
  const Op *find(bool write, uint64_t line, size_t from = 0) const;
  // the last one
  const Op *find_last(bool write, uint64_t line, size_t from = 0) const;
  size_t answered(size_t from = 0) const;
  size_t failed(size_t from = 0) const;  // answered with SLVERR

  std::vector<Op> ops;
  uint64_t read_beats = 0;
  uint64_t last_answer = 0;
  uint64_t completions = 0;

 private:
  void take(bool write, int port, const AxiBurst &burst, uint64_t cycle);
  void answer(bool write, int port, uint32_t id, uint32_t resp, uint64_t cycle, const uint8_t *data, bool last);

  std::deque<size_t> open_[2][kPorts][kAxiIds];
};

// LINK EVENTS
// Recorded messages of one line from an index on, optionally of one opcode.
std::vector<const LinkEvent *> events_of(const HostModel &h, size_t from, Link channel, uint64_t line,
                                         int opcode = -1);
const LinkEvent *first_event(const HostModel &h, size_t from, Link channel, uint64_t line, int opcode = -1);
int count_events(const HostModel &h, size_t from, Link channel, uint64_t line, int opcode = -1);
bool seen(const HostModel &h, size_t from, Link channel, uint64_t line, int opcode = -1);
const LinkEvent *snoop_of(const HostModel &h, size_t from, uint64_t line);
const LinkEvent *rsp_for(const HostModel &h, size_t from, uint32_t cqid);
const LinkEvent *rsp_event(const HostModel &h, size_t from, uint32_t cqid, uint32_t opcode);
size_t requests_of(const HostModel &h, size_t from, uint32_t opcode);
const LinkEvent *wait_event(Bench &b, size_t from, Link channel, uint64_t line, int opcode, uint64_t limit,
                            const char *what);
bool wait_request(Bench &b, size_t from, uint64_t line, const LinkEvent **request, uint64_t limit, const char *what);
const char *rsp_name(uint32_t op);
const char *snoop_rsp_name(uint32_t op);  // names an unknown opcode in words
const char *snoop_name(uint32_t op);
uint32_t pick_snoop_op(Rng &rng);

// WAITS
void release_all(Bench &b);
bool settle(Bench &b, uint64_t limit, const char *what);
bool settle(Bench &b, const char *what);
bool every(Bench &b, uint64_t step, const std::function<bool()> &done, uint64_t limit, const char *what);
uint64_t handshakes(Bench &b);
bool until_accepts_stop(Bench &b, uint64_t quiet, uint64_t limit);
void run_to(Bench &b, uint64_t at);
uint64_t until(Bench &b, uint64_t deadline);

// MESSAGE CLASSES
bool is_pull(uint32_t h2d_rsp_opcode);
bool is_weak(uint32_t d2h_req_opcode);

// LINE VALUES
using Bytes = std::array<uint8_t, kLineBytes>;

Bytes host_line(const HostModel &h, uint64_t line);
Bytes write_value(const Bytes &before, const AxiBurst &burst);
bool same_bytes(const uint8_t *seen, const Bytes &want, uint64_t mask = ~0ull);
bool same(const uint8_t *a, const std::vector<uint8_t> &b);
bool zero_line(const uint8_t *data);
void merge(uint8_t *line, const WriteBeat &beat);
uint64_t partial_mask(Rng &rng);
AxiBurst write_of(Rng &rng, uint64_t line, uint8_t id, uint32_t cls, bool partial = false);

// ADDRESS PLAN
constexpr uint8_t kDescriptorId = 15;  // ordered ID of the descriptor writes

// Fresh lines of a group, spread over the four banks and kept below set 64.
inline uint64_t fresh(uint64_t group, int n) { return bank_line(group, n % 4, n / 4 % 64, n / 256); }

// LINE PREPARATION
uint64_t push_op(Bench &b, int port, const AxiBurst &burst);
bool drain_req_credits(Bench &b, uint64_t group);
bool bind_write_cqids(Bench &b, Rng &rng, uint64_t group, int port_base = 0);
bool own_line(Bench &b, Rng &rng, uint64_t x, bool dirty, uint8_t *written);
bool fill_ways(Bench &b, uint64_t x, int port = 1);
// as own_line, with the read answered GO-M when dirty is set
bool own_line_m(Bench &b, Rng &rng, uint64_t x, bool dirty, uint8_t *written);
bool make_dirty(Bench &b, Rng &rng, const std::vector<uint64_t> &lines,
                std::map<uint64_t, std::vector<uint8_t>> *written);

// Offsets reached, printed at the end of a scenario.
struct Span {
  int64_t low = INT64_MAX, high = INT64_MIN;
  void add(int64_t v) {
    low = std::min(low, v);
    high = std::max(high, v);
  }
};

std::string offsets(const std::set<int64_t> &list);

// FRAME
// Which steps begin and wrap_up take for a group of tests.
enum class TickAtEnd { Keep, IfSet, Clear };

struct Steps {
  bool record = false;        // begin turns on the host's event record
  bool hold_answers = false;  // begin holds every host answer
  bool release = true;        // wrap_up releases held answers, credits and writes
  bool reset_engines = false;
  bool drain = true;          // wrap_up waits for the block to go idle
  bool check_log = false;     // the log must match the model at the end
  TickAtEnd tick = TickAtEnd::Keep;
  bool restore_settings = false;  // weak-write cap and ordered IDs back to reset
  bool clear_host_stats = false;
};

extern const Steps kQuietEnd;     // drain only
extern const Steps kTickEnd;      // drain, clear the tick and the host's error counts
extern const Steps kRecordEnd;    // record from the start, idle engines at the end, then as kTickEnd
extern const Steps kLogEnd;       // drain, compare the log with the model, clear a tick left set
extern const Steps kSettingsEnd;  // as kLogEnd, with the settings restored
extern const Steps kHeldStart;    // answers held from the start, the tick cleared without a drain

template <class Probe>
struct ProbeFrame {
  Probe probe;
  iny::ErrorLogModel log;
  Steps steps;
};

using Frame = ProbeFrame<OpProbe>;

template <class Probe>
void begin(Bench &b, ProbeFrame<Probe> &f, const char *name, const Steps &steps) {
  g_test = name;
  f.steps = steps;
  b.host.clear_faults();
  if (steps.record) b.host.record = true;
  if (steps.hold_answers) b.host.knobs.hold_answers = true;
  f.probe.attach(b);
  csr_write(b, INY_REG_IRQ_ENABLE, INY_IRQ_MASK);
  clear_log(b, f.log);
}

// Leaves the block as the end of a scenario expects it.
template <class Probe>
bool wrap_up(Bench &b, ProbeFrame<Probe> &f) {
  const Steps &s = f.steps;
  if (b.fatal()) return false;
  if (s.release) release_all(b);
  if (s.reset_engines)
    for (auto &engine : b.engines) engine->knobs = EngineKnobs();
  if (s.drain) settle(b, 60000, "the end of the test");
  if (s.check_log) expect_log(b, g_test, f.log, "at the end");
  if (s.tick == TickAtEnd::Clear || (s.tick == TickAtEnd::IfSet && b.csr.timeout_tick)) set_tick(b, 0);
  if (s.restore_settings) {
    if (b.csr.weak_write_cap != 32) set_weak_cap(b, 32);
    for (int p = 0; p < kPorts; ++p)
      if (b.csr.ordered_mask[p]) set_ordered(b, p, 0);
  }
  clear_log(b, f.log);
  Probe::detach(b);
  if (s.clear_host_stats) b.host.stats.poison = b.host.stats.go_err = b.host.stats.wr_err = 0;
  return !b.fatal();
}

// A frame that also hands out fresh lines and keeps a cached line per port.
struct WindowFrame : Frame {
  uint64_t hit[kPorts] = {};  // a cached line per port, read behind each probe on its ID
  uint64_t lead = 0;          // cycles from a push to the AR handshake on an idle port
  int serial = 0;
};

// A line no earlier step has touched.
uint64_t fresh_line(WindowFrame &f, uint64_t group, int bank);
bool answered(const Frame &f, size_t index);

// Releases every hold and waits for the block to go idle.
bool finish(Bench &b, const char *what);

// Every operation since `from` must be answered with OKAY.
void expect_okay(Bench &b, const Frame &f, size_t from, const char *when);
// One pull data message of the line since `from`, compared with the expected value under the mask.
void expect_pull(Bench &b, size_t from, uint64_t line, const Bytes &want, uint64_t mask, const char *what);
void expect_host(Bench &b, uint64_t line, const Bytes &want, const char *what);

// ERROR REGISTERS WITHOUT A MODEL
// Tests of single errors name the counts they expect and read the registers as they are.
extern const char *const kClassNames[INY_ERR_CLASSES];
constexpr uint32_t kLogTick = 64;  // keeps every timeout under 600 cycles

struct LogView {
  uint32_t count[INY_ERR_CLASSES];
  uint32_t first, addr_lo, addr_hi, irq_status, orphans;
};

LogView read_view(Bench &b);
void clear_log(Bench &b);
void expect_counts(Bench &b, const LogView &v, const std::map<int, uint32_t> &want, const char *when);
void expect_first(Bench &b, const LogView &v, int cls, uint32_t id, bool uqid, uint64_t line, const char *when);
void expect_orphans(Bench &b, uint32_t want, const char *when);
void expect_irq(Bench &b, int cls, const char *when);

// AXI answers in arrival order, kept from begin to wrap_up.
struct AxiSeen {
  bool write;
  int port;
  uint32_t id;
  uint32_t resp;
  uint64_t cycle;
  uint8_t data[kLineBytes];
};

extern std::vector<AxiSeen> g_axi;

void watch_axi(Bench &b);
const AxiSeen *find_axi(size_t from, bool write, int port, uint32_t id);
const AxiSeen *wait_axi(Bench &b, size_t from, bool write, int port, uint32_t id, uint64_t limit, const char *what);

// Without a frame: AXI answers watched, the tick at kLogTick, the log cleared.
void begin(Bench &b, const char *name);
bool wrap_up(Bench &b);

}  // namespace directed

#endif
