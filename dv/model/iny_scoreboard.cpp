#include "iny_scoreboard.h"

#include <algorithm>
#include <cinttypes>
#include <cstdlib>
#include <cstring>

#include "iny_scoreboard_core.h"

namespace iny {

namespace {

constexpr int kFinalReportLimit = 20;
constexpr int kShownPerReason = 3;

bool zero(const uint8_t *data) {
  for (int i = 0; i < kLineBytes; ++i) {
    if (data[i]) return false;
  }
  return true;
}

Line to_line(const uint8_t *data) {
  Line value;
  memcpy(value.data(), data, kLineBytes);
  return value;
}

OpKind kind_of_user(uint32_t user) {
  switch (user & 3) {
    case write_class::Ownership:
      return OpKind::Own;
    case write_class::Weak:
      return OpKind::Weak;
    case write_class::Strong:
      return OpKind::Strong;
    default:
      return OpKind::Flush;
  }
}

}  // namespace

ScoreboardCore::ScoreboardCore(const SbConfig &config, LineSource initial)
    : values_(std::move(initial)) {
  Settings start;
  start.rd_shared = config.rd_shared;
  start.clean_policy = config.clean_policy;
  for (int p = 0; p < 4; ++p) start.ordered_mask[p] = config.ordered_mask[p];
  start.weak_write_cap = config.weak_write_cap;
  settings_.set(start, 0);

  // INY_SB_TRACE=<line in hex> prints every event of that line
  if (const char *traced = getenv("INY_SB_TRACE")) trace_line(strtoull(traced, nullptr, 16));
}

// RESULTS

void ScoreboardCore::error(uint64_t cycle, uint64_t line, const std::string &reason,
                           const std::string &detail) {
  ++errors_;

  // a few of each kind, so that one frequent fault does not hide the others
  if (++reasons_[reason] > kShownPerReason) return;
  char head[96];
  snprintf(head, sizeof head, "cycle %" PRIu64 " line 0x%012" PRIx64 ": ", cycle, line);
  std::string text = head + reason;
  if (!detail.empty()) text += " (" + detail + ")";
  if (first_errors_.size() < 60) first_errors_.push_back(text);
  if (log_ && logged_ < log_limit_) {
    ++logged_;
    fprintf(log_, "scoreboard: %s\n", text.c_str());
  }
}

void ScoreboardCore::anomaly(uint64_t cycle, const std::string &text) {
  ++counters_.host_anomalies;
  if (log_ && anomalies_logged_++ < 5) {
    fprintf(log_, "scoreboard: host message dropped by the block at cycle %" PRIu64 ": %s\n", cycle,
            text.c_str());
  }
}

void ScoreboardCore::report(FILE *out) const {
  fprintf(out, "scoreboard: %d errors\n", errors_);
  fprintf(out,
          "scoreboard: read lines %" PRIu64 " (%" PRIu64 " SLVERR), write lines %" PRIu64
          " (%" PRIu64 " SLVERR bursts)\n",
          counters_.read_lines, counters_.read_errors, counters_.write_lines,
          counters_.write_errors);
  fprintf(out,
          "scoreboard: D2H req %" PRIu64 ", rsp %" PRIu64 ", data %" PRIu64 " (%" PRIu64
          " bogus), snoops %" PRIu64 ", host messages dropped %" PRIu64 "\n",
          counters_.d2h_requests, counters_.d2h_responses, counters_.d2h_data,
          counters_.bogus_data, counters_.snoops, counters_.host_anomalies);
  if (values_.relaxed_checks()) {
    fprintf(out, "scoreboard: %" PRIu64 " value checks fell back to the per-byte rule\n",
            values_.relaxed_checks());
  }
  for (const auto &entry : reasons_) {
    fprintf(out, "scoreboard:   %6d x %s\n", entry.second, entry.first.c_str());
  }
  for (const auto &text : first_errors_) fprintf(out, "scoreboard:   %s\n", text.c_str());
}

// SETTINGS

void ScoreboardCore::set_settings(const Settings &settings, uint64_t cycle) {
  if (settings.timeout_tick) ever_timeouts_ = true;
  settings_.set(settings, cycle);
}

// The line stays poisoned until a full-line write or until it leaves the block.
void ScoreboardCore::poison_line(uint64_t line, uint64_t cycle) {
  LineRecord &rec = record(line);
  if (rec.state.may == kHoldI) return;
  rec.state.poison = Tri::Yes;
  if (rec.state.evict) rec.state.evict_poison = Tri::Yes;
  rec.poisoned_until = std::max(rec.poisoned_until, cycle);
  rec.marks.push_back({ErrorMark::Poison, cycle, Line{}});
}

void ScoreboardCore::cache_flushed_orphaned(uint64_t cycle) {
  now_ = std::max(now_, cycle);
  flush_open_ = false;
  trackers_[kCqidCacheFlushed].busy = false;
}

// Ages hold while the tick is 0, so a tracker allocated under an earlier
// nonzero tick can still time out inside the window.
bool ScoreboardCore::timeouts_in(uint64_t, uint64_t to) const {
  return settings_.any(0, to, [](const Settings &s) { return s.timeout_tick != 0; });
}

// AXI SIDE

bool ScoreboardCore::axi_open(uint64_t cycle, const char *channel) {
  now_ = std::max(now_, cycle);
  if (in_reset_) {
    error(cycle, 0, std::string("AXI ") + channel + " transfer while rst_n is low");
    return false;
  }
  return true;
}

Phase ScoreboardCore::phase_at(uint64_t cycle) const {
  if (active_) return cycle < active_cycle_ + kActivationWindow ? Phase::Either : Phase::Normal;
  if (epoch_ > 0 && cycle < down_cycle_ + kDownGrace) return Phase::Either;
  return Phase::MustFail;
}

void ScoreboardCore::ar(const AxiAr &beat) {
  if (!axi_open(beat.cycle, "AR")) return;
  if (beat.port < 0 || beat.port > 3 || beat.id > 15) {
    error(beat.cycle, 0, "AR on a port or ID out of range");
    return;
  }
  auto burst = std::make_unique<ReadBurst>();
  burst->port = beat.port;
  burst->id = beat.id;
  burst->accept = beat.cycle;
  burst->len = beat.len & 0xff;
  burst->phase = phase_at(beat.cycle);
  burst->epoch = epoch_;

  std::vector<LineSpan> spans;
  split_burst(beat.addr, burst->len, beat.size, beat.burst, burst->beats, spans);
  burst->beat_op.resize(burst->beats.size());
  for (size_t k = 0; k < spans.size(); ++k) {
    auto op = std::make_shared<LineOp>();
    op->kind = OpKind::Read;
    op->line = spans[k].line;
    op->accept = op->ready = beat.cycle;
    op->data_done = true;
    op->beats_left = spans[k].beats;
    for (uint32_t i = 0; i < spans[k].beats; ++i) burst->beat_op[spans[k].first_beat + i] = int(k);
    if (burst->phase != Phase::MustFail) record(op->line).ops.push_back(op);
    note(beat.cycle, op->line,
         "AR port " + std::to_string(beat.port) + " id " + std::to_string(beat.id));
    burst->ops.push_back(op);
  }
  reads_[beat.port][beat.id].push_back(std::move(burst));
}

void ScoreboardCore::r(const AxiR &beat) {
  if (!axi_open(beat.cycle, "R")) return;
  if (beat.port < 0 || beat.port > 3 || beat.id > 15) {
    error(beat.cycle, 0, "R on a port or ID out of range");
    return;
  }
  auto &queue = reads_[beat.port][beat.id];
  if (queue.empty()) {
    error(beat.cycle, 0, "R beat on an ID with no read outstanding",
          "port " + std::to_string(beat.port) + " id " + std::to_string(beat.id));
    return;
  }
  ReadBurst &burst = *queue.front();
  const uint32_t index = burst.next++;
  auto &op = burst.ops[burst.beat_op[index]];
  if (beat.last != (index == burst.len)) {
    error(beat.cycle, op->line, "RLAST on the wrong beat",
          "beat " + std::to_string(index) + " of " + std::to_string(burst.len + 1));
  }
  if (beat.resp != axi_resp::OKAY && beat.resp != axi_resp::SLVERR) {
    error(beat.cycle, op->line, "RRESP neither OKAY nor SLVERR", std::to_string(beat.resp));
  }

  const Line seen = to_line(beat.data);
  note(beat.cycle, op->line,
       "R port " + std::to_string(beat.port) + " id " + std::to_string(beat.id) + " resp " +
           std::to_string(beat.resp) + " " + hex_line(seen));
  if (op->seen) {
    if (beat.resp != op->resp) {
      error(beat.cycle, op->line, "beats of one line operation carry different responses");
    } else if (beat.resp == axi_resp::OKAY && seen != op->first) {
      error(beat.cycle, op->line, "beats of one line operation carry different data",
            diff_line(op->first, seen, kAllBytes));
    }
  } else {
    take_binding(op, &burst);
    op->seen = true;
    op->resp = beat.resp;
    op->first = seen;
    trace_op(*op, beat.cycle, beat.resp == axi_resp::OKAY);
    LineRecord &line = record(op->line);
    const bool current = burst.epoch == epoch_ && !timeouts_in(burst.accept, beat.cycle);
    if (op->filled && !op->ambiguous && current && !op->fill_poison) {
      const uint32_t resp = op->fill_error ? axi_resp::SLVERR : axi_resp::OKAY;
      if (beat.resp != resp) {
        error(beat.cycle, op->line, op->fill_error ? "read served by GO-Err returned OKAY"
                                                   : "read served by its own fill returned SLVERR");
      } else if (seen != op->fill) {
        error(beat.cycle, op->line, "read data is not the H2D Data of its own fill",
              diff_line(op->fill, seen, kAllBytes));
      }
    }
    if (beat.resp == axi_resp::OKAY) {
      ++counters_.read_lines;
      if (burst.phase == Phase::MustFail && burst.epoch == epoch_) {
        error(beat.cycle, op->line, "read accepted while the link was not active returned OKAY");
      } else if (line.state.poison == Tri::Yes && line.last_activity < burst.accept &&
                 line.snoops.empty() && burst.epoch == epoch_ &&
                 std::none_of(line.ops.begin(), line.ops.end(),
                              [](const std::shared_ptr<LineOp> &other) {
                                return other->kind != OpKind::Read;
                              })) {
        error(beat.cycle, op->line, "read of a poisoned line returned OKAY");
      }
      const MatchResult match = values_.observe(op->line, burst.accept, beat.cycle, seen, kAllBytes);
      if (!match.ok) {
        error(beat.cycle, op->line, "read data differs from every value the line held",
              diff_line(match.expected, seen, kAllBytes) + ", read accepted at cycle " +
                  std::to_string(burst.accept));
      }
    } else {
      ++counters_.read_errors;
      std::string why;
      if (!read_error_allowed(burst, *op, beat, &why)) error(beat.cycle, op->line, why);
    }
  }

  if (--op->beats_left == 0) drop_op(op);
  if (burst.next > burst.len) queue.pop_front();
}

// A request is tied to the oldest waiting candidate, but the order between
// ports and IDs is free (interface, Where requests meet). A candidate that
// completes while an older one holds a finished request takes that binding
// over, so that the older one can still match the request sent for it later.
void ScoreboardCore::take_binding(const std::shared_ptr<LineOp> &op, const void *owner) {
  if (op->matched || !op->ambiguous) return;
  for (const auto &other : record(op->line).ops) {
    if (other == op || other->kind != op->kind || !other->matched || !other->ambiguous ||
        !other->link_done || other->full != op->full) {
      continue;
    }
    if (op->kind == OpKind::Read ? other->seen : (!other->burst || other->burst == owner)) {
      continue;
    }
    rebind(other, op);
    return;
  }
}

bool ScoreboardCore::mark_in(const LineRecord &record, ErrorMark::Kind kind, uint64_t from,
                             uint64_t to) const {
  for (const auto &mark : record.marks) {
    if (mark.kind == kind && mark.cycle >= from && mark.cycle <= to) return true;
  }
  return false;
}

bool ScoreboardCore::read_error_allowed(const ReadBurst &burst, LineOp &op, const AxiR &beat,
                                        std::string *why) {
  LineRecord &line = record(op.line);
  const uint64_t from = burst.accept;
  const uint64_t to = beat.cycle;

  // GO-Err returns the H2D Data it came with
  for (const auto &mark : line.marks) {
    if (mark.kind != ErrorMark::GoErrRead || mark.cycle < from || mark.cycle > to) continue;
    if (memcmp(mark.data.data(), beat.data, kLineBytes) == 0) {
      if (line.read_tokens > 0) --line.read_tokens;
      return true;
    }
  }
  // A read whose S3 came before the poisoned line left still fails (interface,
  // GO on a read and Completion points).
  if (line.state.poison != Tri::No || line.poisoned_until >= from ||
      mark_in(line, ErrorMark::Poison, from, to)) {
    return true;
  }

  const bool aborted = burst.phase != Phase::Normal || burst.epoch != epoch_;
  if (aborted || timeouts_in(from, to)) {
    if (zero(beat.data)) return true;
    *why = "SLVERR read data is not zero";
    return false;
  }
  if (mark_in(line, ErrorMark::GoErrRead, from, to)) {
    *why = "SLVERR read data is not the H2D Data of the GO-Err";
    return false;
  }
  *why = "SLVERR read with no GO-Err, poison, timeout or recovery in its window";
  return false;
}

void ScoreboardCore::aw(const AxiAw &beat) {
  if (!axi_open(beat.cycle, "AW")) return;
  if (beat.port < 0 || beat.port > 3 || beat.id > 15) {
    error(beat.cycle, 0, "AW on a port or ID out of range");
    return;
  }
  auto owned = std::make_unique<WriteBurst>();
  WriteBurst &burst = *owned;
  burst.port = beat.port;
  burst.id = beat.id;
  burst.accept = beat.cycle;
  burst.order = aw_order_[beat.port]++;
  burst.user = beat.user & 3;
  burst.len = beat.len & 0xff;
  burst.ordered = (settings_.now().ordered_mask[beat.port] >> beat.id) & 1;
  burst.phase = phase_at(beat.cycle);
  burst.epoch = epoch_;

  std::vector<LineSpan> spans;
  split_burst(beat.addr, burst.len, beat.size, beat.burst, burst.beats, spans);
  burst.beat_op.resize(burst.beats.size());
  for (size_t k = 0; k < spans.size(); ++k) {
    auto op = std::make_shared<LineOp>();
    op->kind = kind_of_user(burst.user);
    op->line = spans[k].line;
    op->accept = beat.cycle;
    op->burst = &burst;
    for (uint32_t i = 0; i < spans[k].beats; ++i) burst.beat_op[spans[k].first_beat + i] = int(k);
    if (op->kind == OpKind::Weak) weak_ops_[beat.port].push_back(op);
    burst.ops.push_back(op);
  }

  writes_[beat.port][beat.id].push_back(std::move(owned));
  w_queue_[beat.port].push_back(&burst);
  auto &early = early_w_[beat.port];
  while (!early.empty() && !w_queue_[beat.port].empty()) {
    const AxiW first = early.front();
    early.pop_front();
    attach_w(*w_queue_[beat.port].front(), first);
  }
}

void ScoreboardCore::w(const AxiW &beat) {
  if (!axi_open(beat.cycle, "W")) return;
  if (beat.port < 0 || beat.port > 3) {
    error(beat.cycle, 0, "W on a port out of range");
    return;
  }
  if (w_queue_[beat.port].empty()) {
    early_w_[beat.port].push_back(beat);
    return;
  }
  attach_w(*w_queue_[beat.port].front(), beat);
}

void ScoreboardCore::attach_w(WriteBurst &burst, const AxiW &beat) {
  const uint32_t index = burst.beats_seen++;
  if (beat.last != (index == burst.len)) {
    error(beat.cycle, burst.beats[std::min<size_t>(index, burst.len)].line,
          "WLAST on the wrong beat of a write burst");
  }
  auto &op = burst.ops[burst.beat_op[index]];
  const uint64_t strobes = beat.strb & burst.beats[index].lanes;
  if (op->kind != OpKind::Flush) {
    merge_line(op->data, to_line(beat.data), strobes);
    op->mask |= strobes;
  }
  const bool op_last = index + 1 == burst.beats.size() || burst.beat_op[index + 1] != burst.beat_op[index];
  if (op_last) op_ready(burst, op, beat.cycle);
  if (index == burst.len) w_queue_[burst.port].pop_front();
}

void ScoreboardCore::op_ready(WriteBurst &burst, const std::shared_ptr<LineOp> &op,
                              uint64_t cycle) {
  op->ready = std::max(cycle, burst.accept);
  op->data_done = true;
  note(cycle, op->line,
       "W complete port " + std::to_string(burst.port) + " id " + std::to_string(burst.id) +
           " class " + std::to_string(burst.user) + " " + hex_line(op->data, op->mask));
  op->full = op->kind != OpKind::Flush && op->mask == kAllBytes;
  if (burst.phase == Phase::MustFail) return;
  if (op->kind != OpKind::Flush && op->mask) {
    op->serial = values_.add_write(op->line, op->data, op->mask, op->ready, burst.port, burst.id,
                                   burst.order);
  }
  record(op->line).ops.push_back(op);
  if (op->kind == OpKind::Own) {
    LineEvent event{LineEvent::kOwnReady};
    event.flag2 = op->full;
    event.cycle = op->ready;
    line_event(op->line, event);
  }
}

void ScoreboardCore::drop_op(const std::shared_ptr<LineOp> &op) {
  auto found = lines_.find(op->line);
  if (found == lines_.end()) return;
  auto &ops = found->second.ops;
  ops.erase(std::remove(ops.begin(), ops.end(), op), ops.end());
}

void ScoreboardCore::b(const AxiB &beat) {
  if (!axi_open(beat.cycle, "B")) return;
  if (beat.port < 0 || beat.port > 3 || beat.id > 15) {
    error(beat.cycle, 0, "B on a port or ID out of range");
    return;
  }
  auto &queue = writes_[beat.port][beat.id];
  if (queue.empty()) {
    error(beat.cycle, 0, "B on an ID with no write outstanding",
          "port " + std::to_string(beat.port) + " id " + std::to_string(beat.id));
    return;
  }
  std::unique_ptr<WriteBurst> owned = std::move(queue.front());
  queue.pop_front();
  WriteBurst &burst = *owned;
  const uint64_t line = burst.ops.empty() ? 0 : burst.ops.front()->line;

  if (burst.beats_seen <= burst.len) {
    error(beat.cycle, line, "B before the last W beat of its burst");
    auto &pending = w_queue_[burst.port];
    pending.erase(std::remove(pending.begin(), pending.end(), &burst), pending.end());
  }
  const bool okay = beat.resp == axi_resp::OKAY;
  if (!okay && beat.resp != axi_resp::SLVERR) {
    error(beat.cycle, line, "BRESP neither OKAY nor SLVERR", std::to_string(beat.resp));
  }

  for (auto &op : burst.ops) take_binding(op, &burst);

  if (okay) {
    if (burst.phase == Phase::MustFail && burst.epoch == epoch_) {
      error(beat.cycle, line, "write accepted while the link was not active returned OKAY");
    }
    check_write_okay(burst, beat.cycle);
    counters_.write_lines += burst.ops.size();
  } else {
    ++counters_.write_errors;
    if (!write_error_allowed(burst, beat.cycle)) {
      error(beat.cycle, line, "SLVERR write with no failed request, timeout or recovery in its window");
    }
  }

  for (auto &op : burst.ops) {
    note(beat.cycle, op->line,
         "B port " + std::to_string(beat.port) + " id " + std::to_string(beat.id) + " resp " +
             std::to_string(beat.resp));
    if (op->serial) values_.complete_write(op->serial, beat.cycle, !okay);
    trace_op(*op, beat.cycle, okay);
    // A write tracker that timed out before its request went out still sends the request once it
    // has a CQID (interface, Timeouts), so its operation stays open for that request.
    const bool request_later = !okay && !op->matched && burst.epoch == epoch_ &&
                               (op->kind == OpKind::Strong || op->kind == OpKind::Weak) &&
                               timeouts_in(burst.accept, beat.cycle);
    if (!request_later) drop_op(op);
    op->burst = nullptr;
  }
  auto &weak = weak_ops_[burst.port];
  weak.erase(std::remove_if(weak.begin(), weak.end(),
                            [](const std::shared_ptr<LineOp> &op) { return op->burst == nullptr; }),
             weak.end());
}

void ScoreboardCore::check_write_okay(WriteBurst &burst, uint64_t cycle) {
  const bool normal = burst.phase == Phase::Normal && burst.epoch == epoch_;

  // ordered-ID fence
  uint64_t fence = 0;
  if (burst.ordered) {
    for (const auto &weak : weak_ops_[burst.port]) {
      if (!weak->burst || weak->burst->order >= burst.order) continue;
      if (weak->released) {
        fence = std::max(fence, weak->release_cycle);
      } else if (!weak->ambiguous && normal) {
        error(cycle, burst.ops.front()->line,
              "ordered write completed before an earlier weak write had its ExtCmp",
              "weak write on line 0x" + [&] {
                char text[20];
                snprintf(text, sizeof text, "%" PRIx64, weak->line);
                return std::string(text);
              }());
      }
    }
  }

  for (auto &op : burst.ops) {
    if (fence && op->serial) values_.raise_lo(op->serial, fence);
    if (!op->data_done) continue;
    const bool needs_link = op->kind == OpKind::Weak || op->kind == OpKind::Strong ||
                            op->kind == OpKind::Flush;
    if (op->matched && !op->ambiguous) {
      if (!op->link_done) {
        error(cycle, op->line, "B returned before the line operation completed on the link",
              std::string("CQID ") + std::to_string(op->cqid));
      } else if (op->link_error) {
        error(cycle, op->line, "B OKAY although the line operation failed on the link");
      }
    } else if (needs_link && !op->matched && !op->ambiguous && normal) {
      error(cycle, op->line, "write completed OKAY without any D2H request for its line");
    }
    if (op->kind == OpKind::Own && !op->matched && normal) {
      LineRecord &line = record(op->line);
      LineEvent event{LineEvent::kOwnWrite};
      event.flag = line.last_activity < op->ready && line.snoops.empty();
      event.flag2 = op->full;
      event.cycle = cycle;
      line_event(op->line, event);
    }
  }
}

bool ScoreboardCore::write_error_allowed(const WriteBurst &burst, uint64_t cycle) {
  if (burst.phase != Phase::Normal || burst.epoch != epoch_) return true;
  if (timeouts_in(burst.accept, cycle)) return true;
  // Every failed line operation of the burst pays its own token (interface,
  // Responses). An operation tied to one tracker is judged by that tracker
  // alone, because a mark left on its line by another burst says nothing.
  bool allowed = false;
  for (const auto &op : burst.ops) {
    LineRecord &line = record(op->line);
    bool failed = op->link_error;
    if (!(op->matched && !op->ambiguous && op->link_done)) {
      failed = failed || mark_in(line, ErrorMark::GoErrOwn, burst.accept, cycle) ||
               mark_in(line, ErrorMark::PullErr, burst.accept, cycle);
    }
    if (!failed) continue;
    if (line.write_tokens > 0) --line.write_tokens;
    allowed = true;
  }
  return allowed;
}

// RESET AND LINK

void ScoreboardCore::recovery(uint64_t cycle, bool forget_axi) {
  ++epoch_;
  active_ = false;
  down_cycle_ = cycle;

  // dirty data still in the block is lost, so every line restarts from host memory
  values_.clamp_pending(cycle);
  for (uint64_t line : values_.lines()) values_.barrier(line, host_value(line), cycle);

  // aborted weak writes no longer hold the ordered-ID fence
  for (auto &port : weak_ops_) {
    for (auto &op : port) {
      if (op->released) continue;
      op->released = true;
      op->release_cycle = cycle;
    }
  }

  for (auto &tracker : trackers_) tracker = Tracker{};
  pulls_.clear();
  snoops_.clear();
  flush_open_ = false;
  weak_outstanding_ = 0;
  for (auto &entry : lines_) {
    LineRecord &rec = entry.second;
    rec.state = LineState{};
    rec.base = rec.state;
    rec.log.clear();
    rec.snoops.clear();
    rec.deferred.clear();
    rec.read_tokens = 0;
    rec.write_tokens = 0;
    rec.last_activity = cycle;
    if (forget_axi) rec.ops.clear();
    rec.ops.erase(std::remove_if(rec.ops.begin(), rec.ops.end(),
                                 [](const std::shared_ptr<LineOp> &op) {
                                   return !op->burst && (op->kind == OpKind::Strong || op->kind == OpKind::Weak);
                                 }),
                  rec.ops.end());
  }

  if (forget_axi) {
    for (int p = 0; p < 4; ++p) {
      for (auto &queue : reads_[p]) queue.clear();
      for (auto &queue : writes_[p]) queue.clear();
      w_queue_[p].clear();
      early_w_[p].clear();
      weak_ops_[p].clear();
    }
  }
}

void ScoreboardCore::reset_asserted(uint64_t cycle) {
  now_ = std::max(now_, cycle);
  in_reset_ = true;
  recovery(cycle, true);
}

void ScoreboardCore::reset_released(uint64_t cycle) {
  now_ = std::max(now_, cycle);
  in_reset_ = false;
}

void ScoreboardCore::link_down(uint64_t cycle) {
  now_ = std::max(now_, cycle);
  if (active_) recovery(cycle, false);
}

void ScoreboardCore::link_active(uint64_t cycle) {
  now_ = std::max(now_, cycle);
  active_ = true;
  active_cycle_ = cycle;

  // a transfer in the cycles before activation may still be served
  const uint64_t from = cycle > kActivationWindow ? cycle - kActivationWindow : 0;
  for (int p = 0; p < 4; ++p) {
    for (auto &queue : reads_[p]) {
      for (auto &burst : queue) {
        if (burst->phase == Phase::MustFail && burst->accept >= from) burst->phase = Phase::Either;
      }
    }
    for (auto &queue : writes_[p]) {
      for (auto &burst : queue) {
        if (burst->phase == Phase::MustFail && burst->accept >= from) burst->phase = Phase::Either;
      }
    }
  }
}

// HOUSEKEEPING

void ScoreboardCore::collect(uint64_t cycle) {
  last_collect_ = cycle;
  uint64_t horizon = cycle;
  for (int p = 0; p < 4; ++p) {
    for (auto &queue : reads_[p]) {
      for (auto &burst : queue) horizon = std::min(horizon, burst->accept);
    }
  }
  for (const auto &tracker : trackers_) {
    if (tracker.busy) horizon = std::min(horizon, tracker.issued);
  }
  for (const auto &entry : pulls_) horizon = std::min(horizon, entry.second.issued);
  for (const auto &entry : snoops_) horizon = std::min(horizon, entry.second.accept);
  values_.collect(horizon);
  collect_history(horizon);

  // marks older than any operation still in flight explain nothing
  for (auto &entry : lines_) {
    auto &marks = entry.second.marks;
    uint64_t oldest = horizon;
    for (const auto &op : entry.second.ops) oldest = std::min(oldest, op->accept);
    marks.erase(std::remove_if(marks.begin(), marks.end(),
                               [oldest](const ErrorMark &mark) { return mark.cycle < oldest; }),
                marks.end());
  }
}

// FINAL CHECK

void ScoreboardCore::final_check(const LineSource &host_line) {
  const uint64_t end = now_ + 1;
  int reported = 0;
  auto limited = [&](uint64_t line, const std::string &reason, const std::string &detail = "") {
    if (reported++ < kFinalReportLimit) error(end, line, reason, detail);
    else ++errors_;
  };

  for (const TimeoutNote &note : timeouts_) judge_timeout(note);

  // nothing left in flight
  for (int p = 0; p < 4; ++p) {
    for (int id = 0; id < 16; ++id) {
      for (const auto &burst : reads_[p][id]) {
        limited(burst->ops.front()->line, "read never completed",
                "port " + std::to_string(p) + " id " + std::to_string(id));
      }
      for (const auto &burst : writes_[p][id]) {
        limited(burst->ops.empty() ? 0 : burst->ops.front()->line, "write never completed",
                "port " + std::to_string(p) + " id " + std::to_string(id));
      }
    }
  }
  for (uint32_t cqid = 0; cqid < trackers_.size(); ++cqid) {
    if (trackers_[cqid].busy) {
      limited(trackers_[cqid].line, "D2H request never answered",
              std::string(d2h_req_name(trackers_[cqid].opcode)) + " CQID " + std::to_string(cqid));
    }
  }
  for (const auto &entry : pulls_) {
    limited(entry.second.line, "pull never answered with D2H Data",
            "UQID " + std::to_string(entry.first));
  }
  for (const auto &entry : snoops_) {
    const Snoop &snoop = entry.second;
    if (!snoop.answered) {
      limited(snoop.line, "snoop never answered", "UQID " + std::to_string(entry.first));
    } else {
      limited(snoop.line, "forwarding snoop answer without its D2H Data",
              "UQID " + std::to_string(entry.first));
    }
  }
  for (auto &entry : lines_) {
    const LineRecord &line = entry.second;
    if (line.state.may == kHoldM) {
      limited(entry.first, "dirty line still in the block at the end of the test");
    }
    if (!ever_timeouts_ && line.read_tokens > 0) {
      limited(entry.first, "GO-Err on a read without an SLVERR read");
    }
    if (!ever_timeouts_ && line.write_tokens > 0) {
      limited(entry.first, "failed write request without an SLVERR write");
    }
  }

  // memory image
  std::vector<uint64_t> touched = values_.lines();
  for (const auto &entry : host_) touched.push_back(entry.first);
  std::sort(touched.begin(), touched.end());
  touched.erase(std::unique(touched.begin(), touched.end()), touched.end());
  for (uint64_t line : touched) {
    Line actual{};
    host_line(line, actual.data());
    const MatchResult match = values_.observe(line, end, end + 1, actual, kAllBytes);
    if (!match.ok) {
      limited(line, "host memory differs from the model at the end",
              diff_line(match.expected, actual, kAllBytes));
    }
  }
}

}  // namespace iny

// PUBLIC WRAPPER

Scoreboard::Scoreboard(const SbConfig &config, LineSource initial_line)
    : core_(new iny::ScoreboardCore(config, std::move(initial_line))) {}

Scoreboard::~Scoreboard() = default;

void Scoreboard::ar(const AxiAr &beat) { core_->ar(beat); }
void Scoreboard::aw(const AxiAw &beat) { core_->aw(beat); }
void Scoreboard::w(const AxiW &beat) { core_->w(beat); }
void Scoreboard::r(const AxiR &beat) { core_->r(beat); }
void Scoreboard::b(const AxiB &beat) { core_->b(beat); }
void Scoreboard::d2h_req(const D2hReq &message) { core_->d2h_req(message); }
void Scoreboard::d2h_rsp(const D2hRsp &message) { core_->d2h_rsp(message); }
void Scoreboard::d2h_data(const D2hData &message) { core_->d2h_data(message); }
void Scoreboard::h2d_req(const H2dReq &message) { core_->h2d_req(message); }
void Scoreboard::h2d_rsp(const H2dRsp &message) { core_->h2d_rsp(message); }
void Scoreboard::h2d_data(const H2dData &message) { core_->h2d_data(message); }
const RspVerdict &Scoreboard::last_rsp() const { return core_->last_rsp(); }
void Scoreboard::reset_asserted(uint64_t cycle) { core_->reset_asserted(cycle); }
void Scoreboard::reset_released(uint64_t cycle) { core_->reset_released(cycle); }
void Scoreboard::link_active(uint64_t cycle) { core_->link_active(cycle); }
void Scoreboard::link_down(uint64_t cycle) { core_->link_down(cycle); }

void Scoreboard::set_config(const SbConfig &config, uint64_t cycle) {
  iny::Settings next = core_->settings();
  next.rd_shared = config.rd_shared;
  next.clean_policy = config.clean_policy;
  for (int p = 0; p < 4; ++p) next.ordered_mask[p] = config.ordered_mask[p];
  next.weak_write_cap = config.weak_write_cap;
  core_->set_settings(next, cycle);
}

void Scoreboard::set_alloc_enable(bool enable, uint64_t cycle) {
  iny::Settings next = core_->settings();
  next.alloc_enable = enable;
  core_->set_settings(next, cycle);
}

void Scoreboard::set_timeout_tick(uint32_t tick, uint64_t cycle) {
  iny::Settings next = core_->settings();
  next.timeout_tick = tick;
  core_->set_settings(next, cycle);
}

void Scoreboard::poison_line(uint64_t line, uint64_t cycle) { core_->poison_line(line, cycle); }

void Scoreboard::cache_flushed_orphaned(uint64_t cycle) { core_->cache_flushed_orphaned(cycle); }
void Scoreboard::timeout_logged(uint32_t id, uint64_t line, uint64_t cycle) { core_->timeout_logged(id, line, cycle); }
void Scoreboard::flush_started(uint64_t cycle) { core_->flush_started(cycle); }

void Scoreboard::final_check(LineSource host_line) { core_->final_check(host_line); }
int Scoreboard::errors() const { return core_->errors(); }
const SbCounters &Scoreboard::counters() const { return core_->counters(); }
void Scoreboard::report(FILE *out) const { core_->report(out); }
void Scoreboard::set_log(FILE *log, int limit) { core_->set_log(log, limit); }
void Scoreboard::trace_line(uint64_t line) { core_->trace_line(line); }
