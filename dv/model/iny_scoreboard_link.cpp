#include <algorithm>
#include <cinttypes>
#include <cstring>

#include "iny_log_model.h"
#include "iny_scoreboard_core.h"

namespace iny {

namespace {

constexpr uint64_t kCollectInterval = 20000;
constexpr uint64_t kLineMask = (1ull << 46) - 1;

Line to_line(const uint8_t *data) {
  Line value;
  memcpy(value.data(), data, kLineBytes);
  return value;
}

bool forwards(uint32_t answer) {
  return answer == d2h_rsp::RspIFwdM || answer == d2h_rsp::RspSFwdM;
}

const char *tri_name(Tri value) {
  return value == Tri::Yes ? "yes" : value == Tri::No ? "no" : "either";
}

std::string describe(const LineState &state) {
  std::string text = std::string("held ") + hold_name(state.may);
  if (state.busy) {
    text += std::string(", ") + d2h_req_name(state.opcode) + " CQID " + std::to_string(state.cqid);
    if (is_read_request(state.opcode)) text += state.go ? " with GO" : " without GO";
  }
  if (state.evict && state.evict_pulled) {
    text += std::string(", ") + d2h_req_name(state.evict_opcode) + " pulled";
  }
  return text;
}

}  // namespace

// LINES

LineRecord &ScoreboardCore::record(uint64_t line) { return lines_[line]; }

bool ScoreboardCore::line_event(uint64_t line, const LineEvent &event, HostEffect *effect) {
  LineRecord &rec = record(line);
  LineContext context{&settings_, event.cycle};
  std::string why;
  if (rec.state.poison != Tri::No) rec.poisoned_until = std::max(rec.poisoned_until, event.cycle);
  const bool legal = apply(rec.state, event, context, &why, effect);
  if (!rec.snoops.empty()) {
    rec.log.push_back(event);
    if (!legal) rec.deferred.push_back(why + " at cycle " + std::to_string(event.cycle));
  } else if (!legal) {
    error(event.cycle, line, why);
  }
  return legal;
}

Line ScoreboardCore::host_value(uint64_t line) {
  auto found = host_.find(line);
  return found != host_.end() ? found->second : values_.initial(line);
}

void ScoreboardCore::host_write(uint64_t line, const Line &data, uint64_t mask) {
  Line value = host_value(line);
  merge_line(value, data, mask);
  host_[line] = value;
}

bool ScoreboardCore::link_open(uint64_t cycle, const char *channel) {
  now_ = std::max(now_, cycle);
  if (in_reset_) {
    error(cycle, 0, std::string(channel) + " transfer while rst_n is low");
    return false;
  }
  if (!active_) {
    // transfers in the cycles before the block sees link_up fall are dropped by recovery
    if (epoch_ > 0 && cycle < down_cycle_ + kDownGrace) return false;
    error(cycle, 0, std::string(channel) + " transfer while the link is not active");
    return false;
  }
  if (now_ - last_collect_ > kCollectInterval) collect(now_);
  return true;
}

int ScoreboardCore::weak_limit(uint64_t cycle) const {
  uint64_t from = cycle;
  for (uint32_t cqid = kCqidWriteBase; cqid < kCqidClflushBase; ++cqid) {
    const Tracker &tracker = trackers_[cqid];
    if (!tracker.busy) continue;
    from = std::min(from, tracker.issued);
    if (!tracker.ops.empty()) from = std::min(from, tracker.ops.front()->accept);
  }
  int limit = 1;
  settings_.any(from, cycle, [&limit](const Settings &s) {
    limit = std::max(limit, s.cap());
    return false;
  });
  return limit;
}

// D2H REQ

bool ScoreboardCore::match_op(uint64_t line, uint32_t opcode, uint64_t cycle,
                              std::vector<std::shared_ptr<LineOp>> &found) {
  using namespace d2h_req;
  found.clear();
  for (const auto &op : record(line).ops) {
    if (op->matched || !op->data_done || op->ready > cycle) continue;
    auto alloc = [&](bool on) {
      return settings_.any(op->ready, cycle, [on](const Settings &s) { return s.alloc_enable == on; });
    };
    bool fits = false;
    switch (opcode) {
      case RdAny:
      case RdShared:
        fits = op->kind == OpKind::Read;
        break;
      case RdOwn:
      case RdOwnNoData:
        fits = op->kind == OpKind::Own && op->full == (opcode == RdOwnNoData) && alloc(true);
        break;
      case WrInv:
      case ItoMWr:
        fits = (op->kind == OpKind::Strong || (op->kind == OpKind::Own && alloc(false))) &&
               op->full == (opcode == ItoMWr);
        break;
      case WOWrInv:
      case WOWrInvF:
        fits = op->kind == OpKind::Weak && op->full == (opcode == WOWrInvF);
        break;
      case CLFlush:
        fits = op->kind == OpKind::Flush;
        break;
      default:
        break;
    }
    if (fits) found.push_back(op);
  }
  std::stable_sort(found.begin(), found.end(),
                   [](const std::shared_ptr<LineOp> &a, const std::shared_ptr<LineOp> &b) {
                     return a->accept < b->accept;
                   });
  return !found.empty();
}

void ScoreboardCore::d2h_req(const D2hReq &message) {
  using namespace d2h_req;
  if (!link_open(message.cycle, "D2H Req")) return;
  ++counters_.d2h_requests;
  const uint32_t opcode = message.opcode;
  const uint32_t cqid = message.cqid;
  const uint64_t line = message.line & kLineMask;
  const uint64_t cycle = message.cycle;
  const std::string name = d2h_req_name(opcode);

  note(cycle, line, "D2H Req " + name + " CQID " + std::to_string(cqid));
  if (opcode > CacheFlushed) {
    error(cycle, line, "D2H Req opcode outside d2h_req_op_e", std::to_string(opcode));
    return;
  }

  if (opcode == CacheFlushed) {
    if (cqid != kCqidCacheFlushed || line != 0) {
      error(cycle, line, "CacheFlushed must carry CQID 324 and address 0",
            "CQID " + std::to_string(cqid));
    }
    Tracker &tracker = trackers_[kCqidCacheFlushed];
    if (tracker.busy) error(cycle, 0, "CacheFlushed sent again before its GO-I");
    LineEvent event{LineEvent::kFlushed};
    event.cycle = cycle;
    for (auto &entry : lines_) line_event(entry.first, event);
    tracker = Tracker{};
    tracker.busy = true;
    tracker.opcode = opcode;
    tracker.issued = cycle;
    flush_open_ = true;
    flushed_.push_back(cycle);
    return;
  }
  if (flush_open_) error(cycle, line, name + " between CacheFlushed and its GO-I");

  // CQID map
  bool in_range;
  if (is_read_request(opcode)) {
    in_range = cqid < kCqidReadEnd && ((cqid >> 6) & 3) == bank_of(line);
  } else if (opcode == CLFlush) {
    in_range = cqid >= kCqidClflushBase && cqid < kCqidCacheFlushed;
  } else {
    in_range = cqid >= kCqidWriteBase && cqid < kCqidClflushBase;
  }
  if (!in_range) {
    error(cycle, line, name + " with a CQID outside its range or bank",
          "CQID " + std::to_string(cqid) + ", bank " + std::to_string(bank_of(line)));
    if (cqid >= trackers_.size()) return;
  }
  if (trackers_[cqid].busy) {
    error(cycle, line, "CQID reused while its request is outstanding",
          "CQID " + std::to_string(cqid) + " held by " + d2h_req_name(trackers_[cqid].opcode));
  }

  // the AXI line operation behind it
  std::vector<std::shared_ptr<LineOp>> found;
  LineEvent event{LineEvent::kRequest};
  event.opcode = opcode;
  event.cqid = cqid;
  event.cycle = cycle;
  if (!is_evict(opcode)) {
    if (!match_op(line, opcode, cycle, found)) {
      error(cycle, line, name + " with no AXI line operation of that class and fullness waiting");
    } else {
      const uint64_t from = found.front()->ready;
      event.alloc_on = settings_.any(from, cycle, [](const Settings &s) { return s.alloc_enable; });
      event.alloc_off = settings_.any(from, cycle, [](const Settings &s) { return !s.alloc_enable; });
      if (opcode == RdAny || opcode == RdShared) {
        const bool shared = opcode == RdShared;
        const bool allowed = settings_.any(from, cycle, [shared](const Settings &s) {
          return shared == (s.rd_shared || !s.alloc_enable);
        });
        if (!allowed) error(cycle, line, name + " does not follow CTRL.RD_SHARED and ALLOC_EN");
      }
      found.front()->matched = true;
      found.front()->cqid = cqid;
      found.front()->request = cycle;
      const auto &op = found.front();
      if (!op->burst && (op->kind == OpKind::Strong || op->kind == OpKind::Weak)) drop_op(op);
      if (found.size() > 1) {
        for (auto &op : found) op->ambiguous = true;
      }
    }
  }

  // an earlier evict on the line keeps its Bogus rule in its pull
  LineRecord &rec = record(line);
  if (rec.state.evict && rec.state.evict_pulled) {
    for (auto &entry : pulls_) {
      Pull &pull = entry.second;
      if (pull.line != line || pull.cqid != rec.state.evict_cqid || pull.detached) continue;
      pull.detached = true;
      pull.left = rec.snoops.empty() ? rec.state.data_left : Tri::Either;
      pull.poison = rec.state.evict_poison;
    }
  }

  line_event(line, event);
  rec.last_activity = cycle;
  if (LineHistory *h = history(line)) h->link.push_back({cycle, false, opcode, cqid, false});

  Tracker &tracker = trackers_[cqid];
  tracker = Tracker{};
  tracker.busy = true;
  tracker.line = line;
  tracker.opcode = opcode;
  tracker.issued = cycle;
  tracker.ops = found;

  if (opcode == WOWrInv || opcode == WOWrInvF) {
    ++weak_outstanding_;
    const int limit = weak_limit(cycle);
    if (weak_outstanding_ > limit) {
      error(cycle, line, "more weak writes outstanding than WEAK_WRITE_CAP allows",
            std::to_string(weak_outstanding_) + " > " + std::to_string(limit));
    }
  }
}

// H2D RSP AND DATA

void ScoreboardCore::h2d_rsp(const H2dRsp &message) {
  using namespace h2d_rsp;
  last_rsp_ = RspVerdict{};
  if (!link_open(message.cycle, "H2D Rsp")) return;
  const uint32_t cqid = message.cqid;
  const uint64_t cycle = message.cycle;
  const std::string name = std::string(h2d_rsp_name(message.opcode)) +
                           (message.opcode == GO ? std::string(" ") + go_name(message.go_state) : "") +
                           " CQID " + std::to_string(cqid);
  RspVerdict &verdict = last_rsp_;
  verdict.error_class = err_class::IllegalMessage;

  if (cqid == kCqidCacheFlushed) {
    Tracker &tracker = trackers_[cqid];
    if (tracker.busy && message.opcode == GO && message.go_state == go_state::I) {
      tracker.busy = false;
      flush_open_ = false;
      verdict = RspVerdict{true, true, false, -1, 0, false};
    } else {
      if (tracker.busy && message.opcode == GO_WritePull_Drop) verdict.error_class = err_class::IllegalDrop;
      anomaly(cycle, name);
    }
    return;
  }
  if (cqid >= trackers_.size() || !trackers_[cqid].busy) {
    // A message in the cycle its tracker retired, on the lane after the one that retired it, may still find
    // the tracker bound, so it may log the tracker's line.
    if (cqid < trackers_.size() && trackers_[cqid].retired == cycle) {
      verdict.line = trackers_[cqid].line;
      verdict.line_either = true;
    }
    anomaly(cycle, name + " names no busy tracker");
    return;
  }
  Tracker &tracker = trackers_[cqid];
  note(cycle, tracker.line, "H2D Rsp " + name + " UQID " + std::to_string(message.uqid));
  LineRecord &rec = record(tracker.line);
  if (!rec.state.busy || rec.state.cqid != cqid) {
    anomaly(cycle, name + " for a tracker the model has retired");
    tracker.busy = false;
    return;
  }
  verdict.line = tracker.line;
  if (!host_rsp_accepted(rec.state, message.opcode, message.go_state)) {
    if (message.opcode == GO_WritePull_Drop) verdict.error_class = err_class::IllegalDrop;
    anomaly(cycle, name + " not legal for " + d2h_req_name(tracker.opcode));
    return;
  }
  rec.last_activity = cycle;
  LineEvent event{LineEvent::kHostRsp};
  event.opcode = message.opcode;
  event.value = message.go_state;
  event.cycle = cycle;
  HostEffect effect;
  line_event(tracker.line, event, &effect);
  tracker_effect(cqid, tracker, effect, &message, cycle);
  if (LineHistory *h = history(tracker.line)) h->link.push_back({cycle, true, tracker.opcode, cqid, effect.retired});

  verdict.accepted = true;
  verdict.retired = effect.retired;
  verdict.pull = effect.pull;
  verdict.error_class = -1;
  if (message.opcode == GO_ERR_WritePull) {
    verdict.error_class = err_class::GoErrWritePull;
  } else if (message.opcode == GO && message.go_state == go_state::Err) {
    verdict.error_class = err_class::GoErr;
  }
}

void ScoreboardCore::h2d_data(const H2dData &message) {
  if (!link_open(message.cycle, "H2D Data")) return;
  const uint32_t cqid = message.cqid;
  const uint64_t cycle = message.cycle;
  if (cqid >= trackers_.size() || !trackers_[cqid].busy) {
    anomaly(cycle, "H2D Data for CQID " + std::to_string(cqid) + " names no busy tracker");
    return;
  }
  Tracker &tracker = trackers_[cqid];
  note(cycle, tracker.line,
       "H2D Data CQID " + std::to_string(cqid) + " poison " + std::to_string(message.poison) +
           " " + hex_line(to_line(message.data)));
  LineRecord &rec = record(tracker.line);
  if (!rec.state.busy || rec.state.cqid != cqid || !host_data_accepted(rec.state)) {
    anomaly(cycle, "H2D Data for CQID " + std::to_string(cqid) + " not expected by " +
                       d2h_req_name(tracker.opcode));
    return;
  }
  rec.last_activity = cycle;
  tracker.have_data = true;
  tracker.data = to_line(message.data);
  tracker.data_poison = message.poison;
  tracker.data_cycle = cycle;
  if (message.poison) rec.marks.push_back({ErrorMark::Poison, cycle, tracker.data});

  LineEvent event{LineEvent::kHostData};
  event.flag = message.poison;
  event.cycle = cycle;
  HostEffect effect;
  line_event(tracker.line, event, &effect);
  tracker_effect(cqid, tracker, effect, nullptr, cycle);
}

void ScoreboardCore::tracker_effect(uint32_t cqid, Tracker &tracker, const HostEffect &effect,
                                    const H2dRsp *rsp, uint64_t cycle) {
  using namespace d2h_req;
  LineRecord &rec = record(tracker.line);
  const std::shared_ptr<LineOp> op = tracker.ops.empty() ? nullptr : tracker.ops.front();
  const bool axi_side = !is_evict(tracker.opcode) && op;

  if (effect.pull && rsp) {
    Pull pull;
    pull.line = tracker.line;
    pull.cqid = cqid;
    pull.opcode = tracker.opcode;
    pull.issued = tracker.issued;
    pull.cycle = cycle;
    pull.ops = tracker.ops;
    pull.error = effect.pull_err;
    if (tracker.opcode == WrInv || tracker.opcode == WOWrInv) pull.byte_en = op ? op->mask : 0;
    if (pulls_.count(rsp->uqid)) {
      anomaly(cycle, "pull UQID " + std::to_string(rsp->uqid) + " reused while its data is owed");
    }
    pulls_[rsp->uqid] = pull;
  } else if (effect.pull_err) {
    // GO-Err after the WritePull of a WrInv: the data may be gone already
    for (auto &entry : pulls_) {
      if (entry.second.cqid == cqid && entry.second.line == tracker.line) entry.second.error = true;
    }
  }

  if (rsp && (rsp->opcode == h2d_rsp::ExtCmp || effect.pull_err) && op &&
      (tracker.opcode == WOWrInv || tracker.opcode == WOWrInvF)) {
    for (auto &candidate : tracker.ops) {
      if (candidate->released) continue;
      candidate->released = true;
      candidate->release_cycle = cycle;
      if (!tracker.ops.front()->ambiguous) break;
    }
  }

  if (effect.go_err) {
    const bool own = tracker.opcode == RdOwn || tracker.opcode == RdOwnNoData;
    rec.marks.push_back({own ? ErrorMark::GoErrOwn : ErrorMark::GoErrRead, cycle, tracker.data});
    if (own) {
      ++rec.write_tokens;
    } else {
      ++rec.read_tokens;
    }
  }
  if (effect.pull_err) {
    rec.marks.push_back({ErrorMark::PullErr, cycle, Line{}});
    if (axi_side) ++rec.write_tokens;
  }
  if (effect.installed) {
    check_fill(tracker, cycle);
    if (op && op->kind == OpKind::Read) {
      op->filled = true;
      op->fill_error = effect.go_err;
      op->fill_poison = tracker.data_poison;
      op->fill = tracker.data;
    }

    wake_own_writes(tracker.line, cycle);
  }

  if (effect.retired) {
    tracker.busy = false;
    tracker.retired = cycle;
    if (tracker.opcode == WOWrInv || tracker.opcode == WOWrInvF) --weak_outstanding_;
    if (op) {
      op->link_done = true;
      op->link_error = effect.go_err || effect.pull_err;
    }
  }
}

// Ownership writes that waited on a tracker are looked up again when it
// retires, and the order against a snoop is free, so a write still owed its B
// can hit E or M after an install or a snoop answer (interface, Completion
// points and Where requests meet).
void ScoreboardCore::wake_own_writes(uint64_t line, uint64_t cycle) {
  for (const auto &waiting : record(line).ops) {
    if (waiting->kind != OpKind::Own || waiting->matched || !waiting->data_done) continue;
    LineEvent ready{LineEvent::kOwnReady};
    ready.flag2 = waiting->full;
    ready.cycle = cycle;
    line_event(line, ready);
  }
}

void ScoreboardCore::check_fill(Tracker &tracker, uint64_t cycle) {
  LineRecord &rec = record(tracker.line);
  if (!tracker.have_data || tracker.data_poison || rec.state.go_state == go_state::Err) return;
  const MatchResult match =
      values_.observe(tracker.line, tracker.issued, tracker.data_cycle, tracker.data, kAllBytes);
  if (!match.ok) {
    error(cycle, tracker.line, "H2D Data from the host differs from every value the line held",
          diff_line(match.expected, tracker.data, kAllBytes));
  }
}

// SNOOPS

void ScoreboardCore::h2d_req(const H2dReq &message) {
  if (!link_open(message.cycle, "H2D Req")) return;
  ++counters_.snoops;
  const uint64_t line = message.line & kLineMask;
  if (message.opcode > h2d_req::SnpCur) {
    anomaly(message.cycle, "H2D Req opcode " + std::to_string(message.opcode));
    return;
  }
  if (snoops_.count(message.uqid)) {
    anomaly(message.cycle, "snoop UQID " + std::to_string(message.uqid) + " reused while pending");
    snoops_.erase(message.uqid);
  }
  note(message.cycle, line,
       std::string("H2D Req ") + h2d_req_name(message.opcode) + " UQID " +
           std::to_string(message.uqid));
  LineRecord &rec = record(line);
  Snoop snoop;
  snoop.line = line;
  snoop.opcode = message.opcode;
  snoop.accept = message.cycle;
  snoop.poison_at_accept = rec.state.poison;

  // a pending DirtyEvict forwards its buffered data with its own poison (interface, Snoops)
  if (rec.state.evict && rec.state.evict_poison != Tri::No) {
    snoop.poison_at_accept = merge(snoop.poison_at_accept, rec.state.evict_poison);
  }
  if (rec.snoops.empty()) {
    rec.base = rec.state;
    rec.log.clear();
    rec.deferred.clear();
  } else {
    anomaly(message.cycle, "second snoop on one line while the first is unanswered");
    snoop.start = rec.log.size();
  }
  rec.snoops.push_back(message.uqid);
  rec.last_activity = message.cycle;
  snoops_[message.uqid] = snoop;
}

void ScoreboardCore::resolve_snoop(uint32_t uqid, Snoop &snoop, uint32_t answer,
                                   uint64_t cycle) {
  LineRecord &rec = record(snoop.line);
  LineContext at_answer{&settings_, cycle};
  if (rec.state.poison != Tri::No) rec.poisoned_until = std::max(rec.poisoned_until, cycle);
  std::vector<LineState> survivors;
  std::vector<SnoopOutcome> outcomes;
  std::string allowed_first;
  std::string allowed_last;

  LineState snapshot = rec.base;
  const size_t n = rec.log.size();
  for (size_t k = 0; k <= n; ++k) {
    if (k >= snoop.start) {
      snoop_outcomes(snapshot, snoop.opcode, at_answer, outcomes);
      std::string allowed;
      for (const auto &outcome : outcomes) allowed += std::string(" ") + d2h_rsp_name(outcome.answer);
      if (outcomes.empty()) allowed = " none before the install";
      if (k == snoop.start) allowed_first = describe(snapshot) + ":" + allowed;
      allowed_last = describe(snapshot) + ":" + allowed;
      for (const auto &outcome : outcomes) {
        if (outcome.answer != answer) continue;
        LineState branch = outcome.after;
        bool consistent = true;
        for (size_t j = k; j < n && consistent; ++j) {
          LineContext context{&settings_, rec.log[j].cycle};
          consistent = apply(branch, rec.log[j], context, nullptr);
        }
        if (consistent) survivors.push_back(branch);
      }
    }
    if (k < n) {
      LineContext context{&settings_, rec.log[k].cycle};
      apply(snapshot, rec.log[k], context, nullptr);
    }
  }

  if (!survivors.empty()) {
    LineState merged = survivors.front();
    for (size_t i = 1; i < survivors.size(); ++i) merged = merge(merged, survivors[i]);
    rec.state = merged;
  } else {
    std::string detail = std::string(h2d_req_name(snoop.opcode)) + " accepted at cycle " +
                         std::to_string(snoop.accept) + " answered " + d2h_rsp_name(answer) +
                         "; at accept " + allowed_first;
    if (n) detail += "; after " + std::to_string(n) + " line events " + allowed_last;
    error(cycle, snoop.line, "snoop answer not allowed for the line", detail);
    for (const auto &text : rec.deferred) error(cycle, snoop.line, text);
    rec.deferred.clear();

    snoop_outcomes(rec.state, snoop.opcode, at_answer, outcomes);
    bool forced = false;
    for (const auto &outcome : outcomes) {
      if (outcome.answer == answer) {
        rec.state = outcome.after;
        forced = true;
      }
    }
    if (!forced && !rec.state.busy) {
      if (answer == d2h_rsp::RspSHitSE || answer == d2h_rsp::RspSFwdM) {
        rec.state.may = kHoldS;
      } else if (answer != d2h_rsp::RspVHitV) {
        rec.state.may = kHoldI;
      }
    }
  }

  rec.snoops.erase(std::remove(rec.snoops.begin(), rec.snoops.end(), uqid), rec.snoops.end());
  rec.log.clear();
  rec.base = rec.state;
  if (rec.snoops.empty()) {
    rec.deferred.clear();
  } else {
    for (uint32_t other : rec.snoops) snoops_[other].start = 0;
  }
  rec.last_activity = cycle;
  snoop.answered = true;
  snoop.answer = answer;
  snoop.answer_cycle = cycle;
  if (LineHistory *h = history(snoop.line)) h->snoops.push_back({snoop.opcode, snoop.accept, cycle, answer});
  wake_own_writes(snoop.line, cycle);
}

void ScoreboardCore::d2h_rsp(const D2hRsp &message) {
  if (!link_open(message.cycle, "D2H Rsp")) return;
  ++counters_.d2h_responses;
  auto found = snoops_.find(message.uqid);
  if (message.opcode > d2h_rsp::RspIFwdM) {
    error(message.cycle, found == snoops_.end() ? 0 : found->second.line,
          "D2H Rsp opcode outside d2h_rsp_op_e", std::to_string(message.opcode));
    return;
  }
  if (found == snoops_.end() || found->second.answered) {
    error(message.cycle, 0, "D2H Rsp for a UQID with no snoop waiting",
          "UQID " + std::to_string(message.uqid));
    return;
  }
  Snoop &snoop = found->second;
  note(message.cycle, snoop.line,
       std::string("D2H Rsp ") + d2h_rsp_name(message.opcode) + " UQID " +
           std::to_string(message.uqid));
  resolve_snoop(message.uqid, snoop, message.opcode, message.cycle);
  if (!forwards(message.opcode)) {
    if (snoop.data_seen) {
      error(message.cycle, snoop.line, "snoop data sent for an answer that forwards nothing",
            d2h_rsp_name(message.opcode));
    }
    snoops_.erase(found);
  } else if (snoop.data_seen) {
    snoops_.erase(found);
  }
}

// D2H DATA

void ScoreboardCore::d2h_data(const D2hData &message) {
  if (!link_open(message.cycle, "D2H Data")) return;
  ++counters_.d2h_data;
  if (message.bogus) ++counters_.bogus_data;
  auto pull = pulls_.find(message.uqid);
  if (pull != pulls_.end()) {
    Pull copy = pull->second;
    pulls_.erase(pull);
    pull_data(message.uqid, copy, message);
    return;
  }
  auto snoop = snoops_.find(message.uqid);
  if (snoop != snoops_.end() && !snoop->second.data_seen) {
    snoop_data(message.uqid, snoop->second, message);
    if (snoop->second.answered) snoops_.erase(snoop);
    return;
  }
  error(message.cycle, 0, "D2H Data for a UQID with no pull or snoop owed",
        "UQID " + std::to_string(message.uqid));
}

void ScoreboardCore::pull_data(uint32_t uqid, Pull &pull, const D2hData &message) {
  using namespace d2h_req;
  const uint64_t cycle = message.cycle;
  const uint64_t line = pull.line;
  const Line data = to_line(message.data);
  const std::string name = std::string(d2h_req_name(pull.opcode)) + " pull";
  const std::string which = "UQID " + std::to_string(uqid);
  note(cycle, line,
       "D2H Data " + name + " " + which + " bogus " + std::to_string(message.bogus) +
           " poison " + std::to_string(message.poison) + " " + hex_line(data, message.byte_en));
  auto wrong_enables = [&](uint64_t expected) {
    char detail[96];
    snprintf(detail, sizeof detail, "%s, expected %016" PRIx64 " got %016" PRIx64, which.c_str(),
             expected, message.byte_en);
    error(cycle, line, name + " has the wrong byte enables", detail);
  };

  if (pull.ops.empty() && pull.byte_en && message.byte_en != pull.byte_en) {
    wrong_enables(pull.byte_en);
  }

  if (pull.opcode == DirtyEvict || pull.opcode == CleanEvict) {
    LineRecord &rec = record(line);
    if (!pull.detached && rec.state.evict && rec.state.evict_pulled &&
        rec.state.evict_cqid == pull.cqid) {
      LineEvent event{LineEvent::kPullData};
      event.flag = message.bogus;
      event.flag2 = message.poison;
      event.cycle = cycle;
      line_event(line, event);
    } else if ((pull.left == Tri::Yes && !message.bogus) ||
               (pull.left == Tri::No && message.bogus)) {
      error(cycle, line, name + " breaks the Bogus rule",
            which + ", data left " + tri_name(pull.left) + ", bogus " +
                std::to_string(message.bogus));
    } else if ((pull.poison == Tri::Yes && !message.poison) ||
               (pull.poison == Tri::No && message.poison)) {
      error(cycle, line, name + " has the wrong poison bit", which);
    }
    if (message.bogus) return;
    if (pull.error) {
      // the host drops data pulled with an error, so a dirty line is lost here
      if (pull.opcode == DirtyEvict) values_.barrier(line, host_value(line), cycle);
      return;
    }
    if (!message.poison) {
      const MatchResult match = values_.observe(line, pull.issued, pull.cycle, data, kAllBytes);
      if (!match.ok) {
        error(cycle, line, name + " data differs from every value the line held",
              which + ", " + diff_line(match.expected, data, kAllBytes));
      }
    }
    // Poisoned data is unspecified, so the host's copy becomes the line's value from here.
    if (message.poison) values_.barrier(line, data, cycle);
    host_write(line, data, kAllBytes);
    return;
  }

  // write data from an AXI line operation
  if (message.bogus) error(cycle, line, name + " with Bogus set", which);
  if (message.poison) error(cycle, line, name + " with poison set", which);
  const uint64_t mask = message.byte_en;
  std::shared_ptr<LineOp> actual;
  bool mask_seen = pull.ops.empty();
  for (size_t i = 0; i < pull.ops.size() && !actual; ++i) {
    const auto &op = pull.ops[i];
    if (op->mask != mask) continue;
    mask_seen = true;
    if (std::equal(op->data.begin(), op->data.end(), data.begin(),
                   [&, index = 0](uint8_t a, uint8_t b) mutable {
                     return !((mask >> index++) & 1) || a == b;
                   })) {
      actual = op;
    }
  }
  if (!mask_seen) {
    wrong_enables(pull.ops.front()->mask);
  } else if (!actual && !pull.ops.empty()) {
    const auto &op = pull.ops.front();
    error(cycle, line, name + " data differs from its AXI write",
          which + ", " + diff_line(op->data, data, op->mask));
  }

  // The request was tied to the oldest candidate, but the order between ports
  // and IDs is free (interface, Where requests meet), and the pull data shows
  // which one the block took.
  if (actual && actual != pull.ops.front()) rebind(pull.ops.front(), actual);
  if (!message.bogus && !pull.error) host_write(line, data, mask);
}

void ScoreboardCore::rebind(const std::shared_ptr<LineOp> &assumed,
                            const std::shared_ptr<LineOp> &actual) {
  std::swap(assumed->matched, actual->matched);
  std::swap(assumed->cqid, actual->cqid);
  std::swap(assumed->request, actual->request);
  std::swap(assumed->link_done, actual->link_done);
  std::swap(assumed->link_error, actual->link_error);
  std::swap(assumed->released, actual->released);
  std::swap(assumed->release_cycle, actual->release_cycle);
  auto swap_in = [&](std::vector<std::shared_ptr<LineOp>> &ops) {
    for (auto &op : ops) {
      if (op == assumed) {
        op = actual;
      } else if (op == actual) {
        op = assumed;
      }
    }
  };
  for (auto &tracker : trackers_) swap_in(tracker.ops);
  for (auto &entry : pulls_) swap_in(entry.second.ops);
}

void ScoreboardCore::snoop_data(uint32_t uqid, Snoop &snoop, const D2hData &message) {
  const uint64_t cycle = message.cycle;
  const uint64_t line = snoop.line;
  const Line data = to_line(message.data);
  snoop.data_seen = true;
  const std::string name = "snoop data UQID " + std::to_string(uqid);
  note(cycle, line, "D2H Data " + name + " poison " + std::to_string(message.poison) + " " +
                        hex_line(data));
  if (message.byte_en != kAllBytes) error(cycle, line, name + " without all byte enables");
  if (message.bogus) error(cycle, line, name + " with Bogus set");
  if (snoop.answered && !forwards(snoop.answer)) {
    error(cycle, line, name + " for an answer that forwards nothing", d2h_rsp_name(snoop.answer));
    return;
  }
  LineRecord &rec = record(line);
  if (message.poison && snoop.poison_at_accept == Tri::No &&
      !mark_in(rec, ErrorMark::Poison, snoop.accept, cycle)) {
    error(cycle, line, name + " poisoned although the line is not");
  }
  if (!message.poison) {
    const uint64_t end = snoop.answered ? std::min(snoop.answer_cycle, cycle) : cycle;
    const MatchResult match = values_.observe(line, snoop.accept, end, data, kAllBytes);
    if (!match.ok) {
      error(cycle, line, name + " differs from every value the line held",
            diff_line(match.expected, data, kAllBytes));
    }
  }
  if (message.poison && !message.bogus) values_.barrier(line, data, cycle);
  if (!message.bogus) host_write(line, data, kAllBytes);
}

}  // namespace iny
