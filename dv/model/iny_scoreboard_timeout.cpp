#include <algorithm>
#include <cinttypes>

#include "iny_log_model.h"
#include "iny_scoreboard_core.h"

namespace iny {

namespace {

constexpr uint64_t kHistoryKeep = 500000;  // cycles of line history kept behind the collect horizon
constexpr uint64_t kTimeoutSlack = 200;    // write-tracker timeout answers of one tick, and the log queue
constexpr uint64_t kSetMask = 0x3f;        // A[7:2], a set of the 256 KiB build and part of one of the full build

bool tracker_row(uint32_t answer) {
  return answer == d2h_rsp::RspIFwdM || answer == d2h_rsp::RspIHitSE || answer == d2h_rsp::RspIHitI;
}

std::string cycle_text(const char *what, uint64_t cycle) {
  return std::string(what) + " " + std::to_string(cycle);
}

}  // namespace

// HISTORY

LineHistory *ScoreboardCore::history(uint64_t line) {
  return ever_timeouts_ ? &history_[line] : nullptr;
}

void ScoreboardCore::trace_op(const LineOp &op, uint64_t answer, bool okay) {
  LineHistory *h = history(op.line);
  if (!h) return;
  OpTrace trace;
  trace.kind = op.kind;
  trace.ready = op.ready;
  trace.answer = answer;
  trace.okay = okay;
  trace.matched = op.matched && !op.ambiguous;
  trace.cqid = op.cqid;
  trace.request = op.request;
  h->ops.push_back(trace);
}

void ScoreboardCore::timeout_logged(uint32_t id, uint64_t line, uint64_t cycle) {
  if (id == kCqidCacheFlushed) return;
  timeouts_.push_back({id, line, cycle});
}

void ScoreboardCore::flush_started(uint64_t cycle) { flush_starts_.push_back(cycle); }

// Whether an evict of the line allocated in [from, to] can have come from a miss of another line of its set or
// from a whole-cache flush, so that no operation of the line itself need have made it.
bool ScoreboardCore::victim_possible(uint64_t line, uint64_t from, uint64_t to) const {
  const uint64_t set = (line >> 2) & kSetMask;
  for (const auto &entry : history_) {
    const uint64_t other = entry.first;
    if (other == line || bank_of(other) != bank_of(line) || ((other >> 2) & kSetMask) != set) continue;
    for (const OpTrace &op : entry.second.ops)
      if ((op.kind == OpKind::Read || op.kind == OpKind::Own) && op.ready <= to && op.answer >= from) return true;
  }
  for (const auto &entry : lines_) {
    const uint64_t other = entry.first;
    if (other == line || bank_of(other) != bank_of(line) || ((other >> 2) & kSetMask) != set) continue;
    for (const auto &op : entry.second.ops)
      if ((op->kind == OpKind::Read || op->kind == OpKind::Own) && op->ready <= to) return true;
  }
  for (uint64_t start : flush_starts_) {
    if (start > to) continue;
    const auto end = std::find_if(flushed_.begin(), flushed_.end(), [start](uint64_t at) { return at >= start; });
    if (end == flushed_.end() || *end >= from) return true;
  }
  return false;
}

// TIMED-OUT TRACKERS
// Once the TIMEOUT of a tracker is logged, every operation parked on it ends with SLVERR, whatever a later snoop
// does to the tracker (interface, Timeouts). At the ports an operation is certainly parked when it made the
// tracker: the operation its request was matched to, or, for an evict or an unissued write tracker that no miss
// of another line or whole-cache flush can have made, one of the weak, strong or flush writes of the line whose
// data was in and that were still open. A snoop that finds the tracker is answered from the tracker rows.
void ScoreboardCore::judge_timeout(const TimeoutNote &note) {
  const uint64_t line = note.line;
  const uint64_t logged = note.logged;
  const auto found = history_.find(line);
  static const LineHistory empty;
  const LineHistory &h = found != history_.end() ? found->second : empty;
  const bool unbound = note.id == kUnboundId;
  const bool write_side = unbound || (note.id >= kCqidWriteBase && note.id < kCqidCacheFlushed);
  const std::string logged_text = cycle_text("TIMEOUT logged at cycle", logged) + ", ID " + std::to_string(note.id);

  // the request of the tracker, for a CQID it held
  const LinkTrace *request = nullptr;
  for (const LinkTrace &event : h.link)
    if (!unbound && !event.host && event.cqid == note.id && event.cycle <= logged) request = &event;

  // its own operation
  bool own_seen = false;
  for (const OpTrace &op : h.ops) {
    if (!request || !op.matched || op.cqid != note.id || op.request != request->cycle) continue;
    own_seen = true;
    if (op.answer > logged && op.okay)
      error(op.answer, line, "operation answered OKAY after the TIMEOUT of its own tracker", logged_text);
  }

  if (!write_side) return;
  const bool evict = unbound || (request && is_evict(request->request));
  if (evict && !own_seen) {
    // allocation 7 to 8 tick periods before the timeout, or earlier while the ticks were stopped
    uint32_t longest = 0;
    settings_.any(0, logged, [&longest](const Settings &s) {
      longest = std::max(longest, s.timeout_tick);
      return false;
    });
    const uint64_t span = 8ull * longest + kTimeoutSlack;
    uint64_t from = logged > span ? logged - span : 0;
    if (settings_.any(from, logged, [](const Settings &s) { return s.timeout_tick == 0; })) from = 0;

    // The tracker timed out up to kTimeoutSlack cycles before its TIMEOUT reached the log, and its parked writes
    // may have failed in that time.
    const uint64_t timed_out = logged > kTimeoutSlack ? logged - kTimeoutSlack : 0;
    const bool alloc_off = settings_.any(from, logged, [](const Settings &s) { return !s.alloc_enable; });
    const OpTrace *first_okay = nullptr;
    int candidates = 0;
    bool failed = false;
    for (const OpTrace &op : h.ops) {
      const bool maker = op.kind == OpKind::Weak || op.kind == OpKind::Strong || op.kind == OpKind::Flush ||
                         (op.kind == OpKind::Own && alloc_off);
      if (!maker || op.ready >= logged || op.answer < timed_out) continue;
      ++candidates;
      failed = failed || !op.okay;
      if (op.okay && op.answer >= logged && !first_okay) first_okay = &op;
    }
    if (!victim_possible(line, from, logged)) {
      if (!candidates) {
        error(logged, line, "TIMEOUT of a write tracker of a line that no operation, miss or flush can have made",
              logged_text);
      } else if (!failed && first_okay) {
        error(first_okay->answer, line, "write parked on a timed-out write tracker answered OKAY",
              logged_text + ", " + std::to_string(candidates) + " writes of the line open");
      }
    }
  }

  // The first snoop after the timeout meets the tracker unless another snoop or its last answer may have ended it.
  for (const SnoopTrace &snoop : h.snoops)
    if (snoop.accept < logged && snoop.answer_cycle >= logged) return;
  const SnoopTrace *first = nullptr;
  for (const SnoopTrace &snoop : h.snoops)
    if (snoop.accept >= logged && (!first || snoop.accept < first->accept)) first = &snoop;
  if (!first) return;
  for (const LinkTrace &event : h.link)
    if (event.host && event.last && !is_read_request(event.request) && event.cycle >= logged &&
        event.cycle <= first->answer_cycle)
      return;
  if (!tracker_row(first->answer)) {
    error(first->answer_cycle, line, "snoop of a line held by a timed-out write tracker answered from the cache",
          std::string(h2d_req_name(first->opcode)) + " accepted at cycle " + std::to_string(first->accept) +
              " answered " + d2h_rsp_name(first->answer) + ", " + logged_text);
  }
}

void ScoreboardCore::collect_history(uint64_t horizon) {
  if (horizon < kHistoryKeep) return;
  const uint64_t keep = horizon - kHistoryKeep;
  for (auto entry = history_.begin(); entry != history_.end();) {
    LineHistory &h = entry->second;
    h.ops.erase(std::remove_if(h.ops.begin(), h.ops.end(), [keep](const OpTrace &op) { return op.answer < keep; }),
                h.ops.end());
    h.snoops.erase(std::remove_if(h.snoops.begin(), h.snoops.end(),
                                  [keep](const SnoopTrace &snoop) { return snoop.answer_cycle < keep; }),
                   h.snoops.end());
    h.link.erase(std::remove_if(h.link.begin(), h.link.end(),
                                [keep](const LinkTrace &event) { return event.cycle < keep; }),
                 h.link.end());
    if (h.ops.empty() && h.snoops.empty() && h.link.empty())
      entry = history_.erase(entry);
    else
      ++entry;
  }
}

}  // namespace iny
