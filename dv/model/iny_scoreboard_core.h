#ifndef INY_SCOREBOARD_CORE_H
#define INY_SCOREBOARD_CORE_H

#include <array>
#include <cstdio>
#include <deque>
#include <map>
#include <memory>
#include <string>
#include <unordered_map>
#include <vector>

#include "iny_line_model.h"
#include "iny_ref_model.h"
#include "iny_scoreboard.h"

namespace iny {

constexpr uint64_t kActivationWindow = 2;  // either outcome around link activation
constexpr uint64_t kDownGrace = 4;         // link_up is registered before recovery starts

// Link state at the accept of an AXI transfer
enum class Phase : uint8_t { Normal, Either, MustFail };

enum class OpKind : uint8_t { Read, Own, Weak, Strong, Flush };

struct WriteBurst;

struct LineOp {
  OpKind kind = OpKind::Read;
  uint64_t line = 0;
  uint64_t accept = 0;  // AR or AW cycle
  uint64_t ready = 0;   // all W data in
  bool data_done = false;
  bool full = false;
  Line data{};
  uint64_t mask = 0;
  uint64_t serial = 0;  // value history entry, 0 when none

  // link side
  bool matched = false;
  bool ambiguous = false;
  uint32_t cqid = 0;
  uint64_t request = 0;  // D2H Req transfer of the request it matched
  bool link_done = false;
  bool link_error = false;
  bool released = false;  // weak: ExtCmp received or failed
  uint64_t release_cycle = 0;

  // read side
  bool filled = false;  // installed from the H2D Data of its own request
  bool fill_error = false;
  bool fill_poison = false;
  Line fill{};
  uint32_t beats_left = 0;
  bool seen = false;
  Line first{};
  uint32_t resp = 0;

  WriteBurst *burst = nullptr;
};

struct ReadBurst {
  int port = 0;
  uint32_t id = 0;
  uint64_t accept = 0;
  uint32_t len = 0;
  uint32_t next = 0;
  Phase phase = Phase::Normal;
  uint64_t epoch = 0;
  std::vector<BeatSpan> beats;
  std::vector<int> beat_op;
  std::vector<std::shared_ptr<LineOp>> ops;
};

struct WriteBurst {
  int port = 0;
  uint32_t id = 0;
  uint64_t accept = 0;
  uint64_t order = 0;
  uint32_t user = 0;
  uint32_t len = 0;
  uint32_t beats_seen = 0;
  bool ordered = false;
  Phase phase = Phase::Normal;
  uint64_t epoch = 0;
  std::vector<BeatSpan> beats;
  std::vector<int> beat_op;
  std::vector<std::shared_ptr<LineOp>> ops;
};

// Marks on a line that can explain an error response
struct ErrorMark {
  enum Kind : uint8_t { GoErrRead, GoErrOwn, PullErr, Poison } kind;
  uint64_t cycle;
  Line data;
};

struct LineRecord {
  LineState state;
  LineState base;
  std::vector<LineEvent> log;
  std::vector<uint32_t> snoops;  // unanswered, oldest first
  std::vector<std::string> deferred;
  uint64_t last_activity = 0;
  uint64_t poisoned_until = 0;  // last cycle the line may have been held poisoned
  std::vector<std::shared_ptr<LineOp>> ops;  // AXI line operations in flight
  std::vector<ErrorMark> marks;
  int read_tokens = 0;   // GO-Err reads still owed an SLVERR
  int write_tokens = 0;  // failed writes still owed an SLVERR
};

struct Tracker {
  bool busy = false;
  uint64_t line = 0;
  uint32_t opcode = 0;
  uint64_t issued = 0;
  std::vector<std::shared_ptr<LineOp>> ops;  // first one is the match
  bool have_data = false;
  Line data{};
  bool data_poison = false;
  uint64_t data_cycle = 0;
  uint64_t retired = 0;  // cycle of its last H2D message
};

struct Pull {
  uint64_t line = 0;
  uint32_t cqid = 0;
  uint32_t opcode = 0;
  uint64_t issued = 0;
  uint64_t cycle = 0;
  uint64_t byte_en = kAllBytes;
  std::vector<std::shared_ptr<LineOp>> ops;
  bool error = false;     // the host discards the data
  bool detached = false;  // the line has moved on, so the Bogus rule is kept here
  Tri left = Tri::No;
  Tri poison = Tri::No;
};

struct Snoop {
  uint64_t line = 0;
  uint32_t opcode = 0;
  uint64_t accept = 0;
  size_t start = 0;  // first log entry after the accept
  bool answered = false;
  uint32_t answer = 0;
  uint64_t answer_cycle = 0;
  bool data_seen = false;
  Tri poison_at_accept = Tri::No;
};

// LINE HISTORY
// Kept while timeouts may happen, so that the operations and snoops of a line can be judged once the error log
// shows that a tracker of the line timed out.
struct OpTrace {
  OpKind kind = OpKind::Read;
  uint64_t ready = 0;    // all W data in, the AR for a read
  uint64_t answer = 0;   // first R beat or B
  bool okay = false;
  bool matched = false;
  uint32_t cqid = 0;
  uint64_t request = 0;
};

struct SnoopTrace {
  uint32_t opcode = 0;
  uint64_t accept = 0;
  uint64_t answer_cycle = 0;
  uint32_t answer = 0;
};

struct LinkTrace {
  uint64_t cycle = 0;
  bool host = false;     // H2D Rsp, otherwise D2H Req
  uint32_t request = 0;  // the D2H request opcode of the tracker
  uint32_t cqid = 0;
  bool last = false;     // H2D Rsp that retired the tracker
};

struct LineHistory {
  std::vector<OpTrace> ops;
  std::vector<SnoopTrace> snoops;
  std::vector<LinkTrace> link;
};

struct TimeoutNote {
  uint32_t id = 0;
  uint64_t line = 0;
  uint64_t logged = 0;
};

class ScoreboardCore {
 public:
  ScoreboardCore(const SbConfig &config, LineSource initial);

  void ar(const AxiAr &beat);
  void aw(const AxiAw &beat);
  void w(const AxiW &beat);
  void r(const AxiR &beat);
  void b(const AxiB &beat);
  void d2h_req(const D2hReq &message);
  void d2h_rsp(const D2hRsp &message);
  void d2h_data(const D2hData &message);
  void h2d_req(const H2dReq &message);
  void h2d_rsp(const H2dRsp &message);
  void h2d_data(const H2dData &message);
  const RspVerdict &last_rsp() const { return last_rsp_; }
  void reset_asserted(uint64_t cycle);
  void reset_released(uint64_t cycle);
  void link_active(uint64_t cycle);
  void link_down(uint64_t cycle);
  void set_settings(const Settings &settings, uint64_t cycle);
  void poison_line(uint64_t line, uint64_t cycle);
  void cache_flushed_orphaned(uint64_t cycle);
  void timeout_logged(uint32_t id, uint64_t line, uint64_t cycle);
  void flush_started(uint64_t cycle);
  const Settings &settings() const { return settings_.now(); }
  void final_check(const LineSource &host_line);

  int errors() const { return errors_; }
  const SbCounters &counters() const { return counters_; }
  void report(FILE *out) const;
  void set_log(FILE *log, int limit) {
    log_ = log;
    log_limit_ = limit;
  }
  void trace_line(uint64_t line) {
    tracing_ = true;
    traced_ = line;
  }

 private:
  // RESULTS
  void error(uint64_t cycle, uint64_t line, const std::string &reason,
             const std::string &detail = "");
  void anomaly(uint64_t cycle, const std::string &text);
  void note(uint64_t cycle, uint64_t line, const std::string &text) {
    if (tracing_ && line == traced_ && log_) {
      fprintf(log_, "trace: cycle %llu line 0x%llx: %s\n", (unsigned long long)cycle,
              (unsigned long long)line, text.c_str());
    }
  }

  // AXI SIDE
  bool axi_open(uint64_t cycle, const char *channel);
  Phase phase_at(uint64_t cycle) const;
  void attach_w(WriteBurst &burst, const AxiW &beat);
  void op_ready(WriteBurst &burst, const std::shared_ptr<LineOp> &op, uint64_t cycle);
  void drop_op(const std::shared_ptr<LineOp> &op);
  bool read_error_allowed(const ReadBurst &burst, LineOp &op, const AxiR &beat, std::string *why);
  bool write_error_allowed(const WriteBurst &burst, uint64_t cycle);
  void check_write_okay(WriteBurst &burst, uint64_t cycle);
  bool timeouts_in(uint64_t from, uint64_t to) const;
  bool mark_in(const LineRecord &record, ErrorMark::Kind kind, uint64_t from, uint64_t to) const;

  // LINK SIDE
  bool link_open(uint64_t cycle, const char *channel);
  LineRecord &record(uint64_t line);
  bool line_event(uint64_t line, const LineEvent &event, HostEffect *effect = nullptr);
  void resolve_snoop(uint32_t uqid, Snoop &snoop, uint32_t answer, uint64_t cycle);
  bool match_op(uint64_t line, uint32_t opcode, uint64_t cycle,
                std::vector<std::shared_ptr<LineOp>> &found);
  void tracker_effect(uint32_t cqid, Tracker &tracker, const HostEffect &effect,
                      const H2dRsp *rsp, uint64_t cycle);
  void check_fill(Tracker &tracker, uint64_t cycle);
  void wake_own_writes(uint64_t line, uint64_t cycle);
  void take_binding(const std::shared_ptr<LineOp> &op, const void *owner);
  void pull_data(uint32_t uqid, Pull &pull, const D2hData &message);
  void snoop_data(uint32_t uqid, Snoop &snoop, const D2hData &message);
  void rebind(const std::shared_ptr<LineOp> &assumed, const std::shared_ptr<LineOp> &actual);
  void host_write(uint64_t line, const Line &data, uint64_t mask);
  Line host_value(uint64_t line);
  void recovery(uint64_t cycle, bool forget_axi);

  // TIMED-OUT TRACKERS
  void trace_op(const LineOp &op, uint64_t answer, bool okay);
  LineHistory *history(uint64_t line);
  bool victim_possible(uint64_t line, uint64_t from, uint64_t to) const;
  void judge_timeout(const TimeoutNote &note);
  void collect_history(uint64_t horizon);
  void collect(uint64_t cycle);
  int weak_limit(uint64_t cycle) const;

  SettingsHistory settings_;
  ValueModel values_;
  SbCounters counters_{};
  int errors_ = 0;
  uint64_t anomalies_logged_ = 0;
  FILE *log_ = stderr;
  int log_limit_ = 20;
  int logged_ = 0;
  std::map<std::string, int> reasons_;
  std::vector<std::string> first_errors_;
  uint64_t now_ = 0;
  bool tracing_ = false;
  uint64_t traced_ = 0;

  // link and reset
  bool in_reset_ = false;
  bool active_ = false;
  uint64_t active_cycle_ = 0;
  uint64_t down_cycle_ = 0;
  uint64_t epoch_ = 0;
  bool ever_timeouts_ = false;

  // AXI
  std::array<std::array<std::deque<std::unique_ptr<ReadBurst>>, 16>, 4> reads_;
  std::array<std::deque<WriteBurst *>, 4> w_queue_;
  std::array<std::deque<AxiW>, 4> early_w_;
  std::array<std::array<std::deque<std::unique_ptr<WriteBurst>>, 16>, 4> writes_;
  std::array<uint64_t, 4> aw_order_{};
  std::array<std::vector<std::shared_ptr<LineOp>>, 4> weak_ops_;  // weak line ops in AW order, per port

  // link
  std::unordered_map<uint64_t, LineRecord> lines_;
  std::array<Tracker, 325> trackers_;
  std::unordered_map<uint32_t, Pull> pulls_;
  RspVerdict last_rsp_;
  std::unordered_map<uint32_t, Snoop> snoops_;
  std::unordered_map<uint64_t, Line> host_;
  bool flush_open_ = false;
  int weak_outstanding_ = 0;
  std::unordered_map<uint64_t, LineHistory> history_;
  std::vector<TimeoutNote> timeouts_;
  std::vector<uint64_t> flush_starts_;  // FLUSH_CTRL.START writes
  std::vector<uint64_t> flushed_;       // CacheFlushed transfers
  uint64_t last_collect_ = 0;
};

}  // namespace iny

#endif
