#include "iny_host.h"

#include <algorithm>
#include <cstdlib>
#include <string>

#include "iny_ref_model.h"
#include "iny_scoreboard.h"

namespace {

constexpr int kReqDepthBlock = 64;  // H2D Req credits, one per snoop tracker
constexpr int kRspDepthBlock = 8;
constexpr int kDataDepthBlock = 8;
constexpr uint64_t kApplyBound = 16;  // cycles from an H2D Rsp or Data transfer to its credit
constexpr int kReadyLowMost = 8;      // H2D Rsp and Data ready low in a row while active
constexpr uint64_t kFullLine = ~0ull;

bool is_read(uint32_t op) { return op <= iny::d2h_req::RdOwnNoData; }
bool is_evict(uint32_t op) {
  return op == iny::d2h_req::DirtyEvict || op == iny::d2h_req::CleanEvict ||
         op == iny::d2h_req::CleanEvictNoData;
}
bool full_line_pull(uint32_t op) {
  return op == iny::d2h_req::DirtyEvict || op == iny::d2h_req::CleanEvict ||
         op == iny::d2h_req::ItoMWr || op == iny::d2h_req::WOWrInvF;
}
bool cqid_fits(uint32_t op, uint32_t cqid) {
  if (is_read(op)) return cqid < iny::kCqidReadEnd;
  if (op == iny::d2h_req::CLFlush) return cqid >= iny::kCqidClflushBase && cqid < iny::kCqidCacheFlushed;
  if (op == iny::d2h_req::CacheFlushed) return cqid == iny::kCqidCacheFlushed;
  return cqid >= iny::kCqidWriteBase && cqid < iny::kCqidClflushBase;
}

const char *req_name(uint32_t op) {
  static const char *names[] = {"RdShared", "RdAny", "RdOwn", "RdOwnNoData", "DirtyEvict",
                                "CleanEvict", "CleanEvictNoData", "WrInv", "ItoMWr", "WOWrInv",
                                "WOWrInvF", "CLFlush", "CacheFlushed"};
  return op < 13 ? names[op] : "illegal";
}

const char *const kFaultClasses[] = {"GO", "WritePull", "GO_WritePull", "GO_WritePull_Drop",
                                     "GO_ERR_WritePull", "Fast_GO_WritePull", "ExtCmp", "Data"};
const char *const kGoStates[] = {"I", "S", "E", "M", "Err"};

}  // namespace

// FAULT OPTIONS
std::vector<HostFault> &host_fault_defaults() {
  static std::vector<HostFault> faults;
  return faults;
}

bool parse_host_fault(const char *text, HostFault *out) {
  HostFault fault;
  std::vector<std::string> fields;
  std::string field;
  for (const char *c = text;; ++c) {
    if (*c == ':' || *c == 0) {
      fields.push_back(field);
      field.clear();
      if (*c == 0) break;
    } else {
      field += *c;
    }
  }
  if (fields.size() < 2) return false;
  if (fields[0] == "drop")
    fault.action = FaultAction::Drop;
  else if (fields[0] == "delay")
    fault.action = FaultAction::Delay;
  else if (fields[0] == "dup")
    fault.action = FaultAction::Duplicate;
  else
    return false;

  // GO takes an optional state, GO-M for example
  fault.message = -1;
  const std::string &name = fields[1];
  for (int i = 0; i <= kFaultData; ++i)
    if (name == kFaultClasses[i]) fault.message = i;
  if (name.compare(0, 3, "GO-") == 0) {
    for (uint32_t state = 0; state <= iny::go_state::Err; ++state)
      if (name.substr(3) == kGoStates[state]) {
        fault.message = iny::h2d_rsp::GO;
        fault.go_state = static_cast<int>(state);
      }
  }
  if (fault.message < 0) return false;

  for (size_t i = 2; i < fields.size(); ++i) {
    const size_t eq = fields[i].find('=');
    if (eq == std::string::npos) return false;
    const std::string key = fields[i].substr(0, eq);
    const long long value = strtoll(fields[i].c_str() + eq + 1, nullptr, 0);
    if (key == "cqid")
      fault.cqid = static_cast<int>(value);
    else if (key == "count")
      fault.count = static_cast<int>(value);
    else if (key == "delay")
      fault.delay = static_cast<uint64_t>(value);
    else
      return false;
  }
  if (fault.action != FaultAction::Drop && fault.delay == 0)
    fault.delay = fault.action == FaultAction::Delay ? 2000 : 16;
  *out = fault;
  return true;
}

HostModel::HostModel(Dut &dut, Scoreboard &scoreboard, uint64_t seed)
    : dut_(dut), scoreboard_(scoreboard), rng_(seed ^ 0x5eed0f4057ull), seed_(seed) {
  requests_.resize(iny::kCqidCacheFlushed + 1);
  recent_.reserve(8192);
  faults = host_fault_defaults();
}

// MEMORY IMAGE
void HostModel::initial_line(uint64_t line, uint8_t *out) const {
  for (int word = 0; word < 8; ++word) {
    const uint64_t v = mix64(seed_ * 0x100000001b3ull ^ (line << 3 | word));
    memcpy(out + word * 8, &v, 8);
  }
}

void HostModel::line(uint64_t line, uint8_t *out) const {
  auto it = memory_.find(line);
  if (it == memory_.end())
    initial_line(line, out);
  else
    memcpy(out, it->second.data(), kLineBytes);
}

void HostModel::apply(uint64_t line_addr, const uint8_t *data, uint64_t be) {
  auto it = memory_.find(line_addr);
  if (it == memory_.end()) {
    std::array<uint8_t, kLineBytes> fresh;
    initial_line(line_addr, fresh.data());
    it = memory_.emplace(line_addr, fresh).first;
  }
  for (int i = 0; i < kLineBytes; ++i)
    if (be >> i & 1) it->second[i] = data[i];
}

// HELPERS
uint64_t HostModel::latency(bool write) {
  const double ns = (write && knobs.wr_lat_ns >= 0) ? knobs.wr_lat_ns : knobs.lat_ns;
  if (ns >= 0) return std::max<uint64_t>(1, ns_to_cycles(ns));
  return rng_.range(ns_to_cycles(200), ns_to_cycles(900));
}

uint32_t HostModel::new_uqid() {
  for (;;) {
    const uint32_t uqid = next_uqid_;
    next_uqid_ = next_uqid_ == 4095 ? 1 : next_uqid_ + 1;
    if (!pulls_.count(uqid) && !snoops_.count(uqid)) return uqid;
  }
}

// The line stays in P until its install, which the ports do not show. A fill counts as pending for a snoop when
// its GO transferred before the snoop's D2H Rsp was first valid, so that the lookup may have seen it, and its
// latest install is not before the snoop's H2D Req.
bool HostModel::fill_pending(uint64_t line_addr, uint64_t from, uint64_t to) const {
  auto it = lines_.find(line_addr);
  if (it == lines_.end()) return false;
  for (int index : it->second.fills) {
    const iny::FillRecord &fill = fill_log_[index];
    const uint64_t latest = fill_latest_[index] ? fill_latest_[index] : iny::kNever;
    if (fill.go && fill.go < to && latest >= from) return true;
  }
  return false;
}

void HostModel::fill_complete(int index, uint64_t cycle) {
  if (index < 0) return;
  const uint32_t bank = iny::bank_of(fill_log_[index].line) & 3;
  const iny::InstallOrder::DueTest due = [this](uint32_t b, uint64_t from, uint64_t to) {
    return timeout_due_now(b, from, to);
  };
  fill_latest_[index] = installs_.complete(bank, cycle, due);
}

// TIMEOUT INSTALLS
// Whether an operation still open will fail is not known yet, so every open one counts from 7 tick periods
// after its address handshake.
bool HostModel::timeout_due_now(uint32_t bank, uint64_t from, uint64_t to) const {
  if (!ticks_.ever_set()) return false;
  const std::multiset<uint64_t> &open = open_accepts_[bank];
  if (!open.empty() && ticks_.after_periods(*open.begin(), iny::kAgeLimit - 1) <= to) return true;
  return iny::timeout_due_in(iny::timeout_dues(failed_ops_, ticks_), bank, from, to);
}

void HostModel::line_op_open(uint64_t line_addr, uint64_t accept) {
  ++open_ops_[{line_addr, accept}];
  open_accepts_[iny::bank_of(line_addr) & 3].insert(accept);
}

void HostModel::line_op_close(uint64_t line_addr, uint64_t accept, uint64_t cycle, bool failed) {
  auto it = open_ops_.find({line_addr, accept});
  if (it == open_ops_.end()) return;
  if (--it->second == 0) open_ops_.erase(it);
  const uint32_t bank = iny::bank_of(line_addr) & 3;
  std::multiset<uint64_t> &open = open_accepts_[bank];
  auto at = open.find(accept);
  if (at != open.end()) open.erase(at);
  if (failed && ticks_.after_periods(accept, iny::kAgeLimit - 1) <= cycle)
    failed_ops_.push_back({line_addr, accept, cycle, true});
}

std::vector<iny::TimeoutDue> HostModel::timeout_dues() const {
  std::vector<iny::LineOpRecord> ops = failed_ops_;
  for (const auto &entry : open_ops_) ops.push_back({entry.first.first, entry.first.second, iny::kNever, false});
  return iny::timeout_dues(ops, ticks_);
}

void HostModel::schedule(uint64_t at, uint32_t cqid, Event event) {
  timed_.push({at, cqid, requests_[cqid].gen, event});
}

void HostModel::follow(uint64_t at, uint32_t cqid, Event event) {
  if (knobs.hold_follow)
    follows_.push_back({at, cqid, requests_[cqid].gen, event});
  else
    schedule(at, cqid, event);
}

void HostModel::note_recent(uint64_t line_addr, uint64_t cycle) {
  if (recent_.size() < 8192) {
    recent_.push_back({line_addr, cycle});
  } else {
    recent_[recent_next_] = {line_addr, cycle};
    recent_next_ = (recent_next_ + 1) % recent_.size();
  }
}

bool HostModel::idle() const {
  if (!sweep_.empty() || !pulls_.empty() || !snoops_.empty() || !rsp_q_.empty() || !data_q_.empty() ||
      !req_q_.empty() || !timed_.empty() || !blocked_.empty() || !delayed_.empty() || !follows_.empty())
    return false;
  for (const Request &r : requests_)
    if (r.busy && !r.abandoned) return false;
  return true;
}

void HostModel::check_drained(uint64_t cycle) {
  for (uint32_t cqid = 0; cqid < requests_.size(); ++cqid) {
    const Request &r = requests_[cqid];
    if (r.busy && !r.abandoned)
      errors().fail(cycle, "host", "%s cqid %u line 0x%llx still open at the end", req_name(r.op),
                    cqid, static_cast<unsigned long long>(r.line));
  }
  for (const auto &p : pulls_)
    errors().fail(cycle, "host", "pull uqid %u for cqid %u line 0x%llx never got its data",
                  p.first, p.second.cqid, static_cast<unsigned long long>(p.second.line));
  for (const auto &s : snoops_)
    errors().fail(cycle, "host", "snoop uqid %u line 0x%llx never completed (rsp %d data %d)",
                  s.first, static_cast<unsigned long long>(s.second.line), s.second.rsp,
                  s.second.data);
}

void HostModel::print_state(FILE *out) const {
  int busy = 0;
  for (const Request &r : requests_) busy += r.busy;
  fprintf(out,
          "host: link %s, credits held by the block D2H Req %d Rsp %d Data %d, by the host H2D Req %d "
          "Rsp %d Data %d, queued H2D Req %zu Rsp %zu Data %zu, open requests %d, pulls %zu, snoops %zu\n",
          active_ ? "active" : (rising_ ? "rising" : "down"), d2h_req_credits_, d2h_rsp_credits_,
          d2h_data_credits_, h2d_req_credits_, h2d_rsp_credits_, h2d_data_credits_, req_q_.size(),
          rsp_q_.size(), data_q_.size(), busy, pulls_.size(), snoops_.size());
}

// LINK
void HostModel::link_lost(uint64_t cycle) {
  lost_at_ = cycle;
  for (iny::SnoopRecord &r : snoop_log_)
    if (!r.answered && !r.lost) {
      r.lost = true;
      r.sent = cycle;
    }
  trips_.clear();
  early_ready_seen_ = early_credit_seen_ = false;
  for (Request &r : requests_) {
    r.busy = false;
    r.gen = gen_++;
  }
  lines_.clear();
  pulls_.clear();
  snoops_.clear();
  while (!timed_.empty()) timed_.pop();
  blocked_.clear();
  delayed_.clear();
  held_.clear();
  follows_.clear();
  req_grants_ = 0;
  sweep_.clear();
  recent_.clear();
  recent_next_ = 0;
  rsp_q_.clear();
  data_q_.clear();
  req_q_.clear();
  rsp_queued_ = rsp_accepted_ = 0;
  rsp_shown_ = 0;
  data_shown_ = req_shown_ = false;
  h2d_req_credits_ = h2d_rsp_credits_ = h2d_data_credits_ = 0;
  d2h_req_credits_ = d2h_rsp_credits_ = d2h_data_credits_ = 0;
  req_return_.clear();
  rsp_return_.clear();
  data_return_.clear();
  req_stable_[0] = req_stable_[1] = rsp_stable_ = data_stable_ = StableCheck();
  rsp_owed_.clear();
  data_owed_.clear();
  rsp_showing_ = false;
  active_ = rising_ = credits_given_ = false;
}

void HostModel::link_rising(uint64_t cycle) {
  rising_ = true;
  // The block counts credit returns from the start of recovery, so the depth can go at once,
  // unless link_up was low too briefly for the block to have started its recovery yet.
  if (cycle > lost_at_ + 2 * kLinkSampleDelay && rng_.chance(0.5)) give_credits(cycle);
}

void HostModel::give_credits(uint64_t cycle) {
  credits_given_ = true;
  for (int i = 0; i < knobs.req_depth; ++i) req_return_.push_back(cycle);
  for (int i = 0; i < knobs.rsp_depth; ++i) rsp_return_.push_back(cycle);
  for (int i = 0; i < knobs.data_depth; ++i) data_return_.push_back(cycle);
}

// D2H REQUESTS
void HostModel::on_d2h_req(uint32_t op, uint32_t cqid, uint64_t line_addr, uint64_t cycle) {
  if (op > iny::d2h_req::CacheFlushed) {
    errors().fail(cycle, "host", "D2H Req opcode %u out of range", op);
    return;
  }
  if (!cqid_fits(op, cqid))
    errors().fail(cycle, "host", "%s with cqid %u outside its range", req_name(op), cqid);
  if (cqid >= requests_.size()) return;
  Request &r = requests_[cqid];
  if (r.busy) {
    errors().fail(cycle, "host", "%s reuses cqid %u while %s line 0x%llx is open", req_name(op),
                  cqid, req_name(r.op), static_cast<unsigned long long>(r.line));
    return;
  }

  bool taken = false;
  if (op != iny::d2h_req::CacheFlushed) {
    LineInfo &li = info(line_addr);
    if (li.cqid >= 0)
      errors().fail(cycle, "host", "%s cqid %u on line 0x%llx while %s cqid %d is open",
                    req_name(op), cqid, static_cast<unsigned long long>(line_addr),
                    req_name(requests_[li.cqid].op), li.cqid);
    li.cqid = cqid;
    if (op == iny::d2h_req::DirtyEvict && li.sf != SF_E && !li.snooped_away)
      errors().fail(cycle, "host", "DirtyEvict of line 0x%llx the snoop filter has not given out as E/M",
                    static_cast<unsigned long long>(line_addr));
    if ((op == iny::d2h_req::CleanEvict || op == iny::d2h_req::CleanEvictNoData) &&
        li.sf == SF_I && !li.snooped_away)
      errors().fail(cycle, "host", "%s of line 0x%llx the snoop filter says the device does not hold",
                    req_name(op), static_cast<unsigned long long>(line_addr));
    if (!is_read(op)) li.sf = SF_I;
    taken = li.snooped_away;
    li.snooped_away = false;
    if (knobs.recent_any_request) note_recent(line_addr, cycle);
  }

  r = Request();
  r.busy = true;
  r.op = op;
  r.line = line_addr;
  r.gen = gen_++;
  r.issued = cycle;
  r.read = is_read(op);
  r.taken = taken;
  if (r.read)
    ++stats.reads;
  else
    ++stats.writes;
  const bool write_tracker = cqid >= iny::kCqidWriteBase && cqid < iny::kCqidClflushBase;

  // fills and dirty victims for the bounds
  if (r.read) {
    iny::FillRecord fill;
    fill.line = line_addr;
    fill.request = cycle;
    fill.has_data = op != iny::d2h_req::RdOwnNoData;
    r.fill = static_cast<int>(fill_log_.size());
    fill_log_.push_back(fill);
    fill_latest_.push_back(0);
    std::vector<int> &fills = info(line_addr).fills;
    if (fills.size() == kFillsKept) fills.erase(fills.begin());
    fills.push_back(r.fill);
  }
  if (write_tracker) trips_[r.gen] = WriteTrip{cycle, 0, 0, 0};
  if (cycle >= window_start && cycle < window_end) {
    if (r.read) {
      ++stats.window_fills;
      if (op != iny::d2h_req::RdOwnNoData) ++stats.window_data_fills;
    }
    if (op == iny::d2h_req::DirtyEvict) ++stats.window_dirty_victims;
    ++stats.window_req_ops[op & 15];
  }
  if (write_tracker) stats.most_open_writes = std::max(stats.most_open_writes, open_writes());
  if (knobs.hold_answers || (knobs.hold_writes && write_tracker))
    held_.push_back({cqid, r.gen});
  else
    schedule(cycle + latency(!r.read), cqid, r.read ? EV_READ : EV_WRITE);
}

// DIRECTED CONTROL
int HostModel::open_writes() const {
  int open = 0;
  for (uint32_t cqid = iny::kCqidWriteBase; cqid < iny::kCqidClflushBase && cqid < requests_.size(); ++cqid)
    open += requests_[cqid].busy;
  return open;
}

void HostModel::release_answers(uint64_t at) {
  for (const auto &held : held_) {
    const Request &r = requests_[held.first];
    if (r.busy && r.gen == held.second) timed_.push({at, held.first, held.second, r.read ? EV_READ : EV_WRITE});
  }
  held_.clear();
}

bool HostModel::release_follow(uint64_t line_addr, uint64_t at) {
  for (auto it = follows_.begin(); it != follows_.end(); ++it) {
    const Request &r = requests_[it->cqid];
    if (!r.busy || r.gen != it->gen || r.line != line_addr) continue;
    timed_.push({at, it->cqid, it->gen, it->event});
    follows_.erase(it);
    return true;
  }
  return false;
}

void HostModel::release_follows(uint64_t at) {
  for (const Timed &t : follows_) timed_.push({at, t.cqid, t.gen, t.event});
  follows_.clear();
}

bool HostModel::take_held(uint32_t cqid) {
  for (auto it = held_.begin(); it != held_.end(); ++it) {
    Request &r = requests_[it->first];
    if (it->first != cqid || !r.busy || r.gen != it->second) continue;
    held_.erase(it);
    r.answered = true;
    return true;
  }
  return false;
}

uint32_t HostModel::send_pull(uint32_t opcode, uint32_t cqid) {
  const uint32_t uqid = register_pull(opcode, cqid, false);
  send_raw_rsp(opcode, cqid, iny::go_state::I, uqid);
  return uqid;
}

// A raw GO_WritePull_Drop has already closed a CleanEvict.
void HostModel::close_request(uint32_t cqid) {
  Request &r = requests_[cqid];
  if (!r.busy) return;
  r.remaining = 1;
  message_done(cqid, r.gen, now_);
}

bool HostModel::release_answer(uint64_t line_addr, uint64_t at) {
  for (auto it = held_.begin(); it != held_.end(); ++it) {
    const Request &r = requests_[it->first];
    if (!r.busy || r.gen != it->second || r.line != line_addr) continue;
    timed_.push({at, it->first, it->second, r.read ? EV_READ : EV_WRITE});
    held_.erase(it);
    return true;
  }
  return false;
}

void HostModel::note(uint64_t cycle, Link channel, uint32_t opcode, uint32_t id, uint64_t line_addr,
                     bool bogus, const uint8_t *data, bool poison) {
  if (!record) return;
  LinkEvent e{cycle, channel, opcode, id, line_addr, bogus, poison, {}};
  if (data) memcpy(e.data, data, kLineBytes);
  events.push_back(e);
}

// ANSWERS
bool HostModel::answer_read(uint32_t cqid, uint64_t cycle) {
  Request &r = requests_[cqid];
  LineInfo &li = info(r.line);
  if ((li.snoop && !knobs.answer_behind_snoop) || li.pull) return false;

  const bool err = rng_.chance(knobs.go_err);
  const double u = rng_.unit();
  switch (r.op) {
    case iny::d2h_req::RdShared:
      r.go_state = err ? iny::go_state::Err : (u < knobs.go_i ? iny::go_state::I : iny::go_state::S);
      break;
    case iny::d2h_req::RdAny:
      if (err)
        r.go_state = iny::go_state::Err;
      else if (u < knobs.go_i)
        r.go_state = iny::go_state::I;
      else if (u < knobs.go_i + knobs.go_s)
        r.go_state = iny::go_state::S;
      else
        r.go_state = rng_.chance(knobs.go_m) ? iny::go_state::M : iny::go_state::E;
      break;
    default:
      r.go_state = err ? iny::go_state::Err
                       : (rng_.chance(knobs.go_m) ? iny::go_state::M : iny::go_state::E);
      break;
  }
  if (err) ++stats.go_err;

  const bool data = r.op != iny::d2h_req::RdOwnNoData;
  line(r.line, r.data);
  r.poison = data && rng_.chance(knobs.poison);
  if (r.poison) ++stats.poison;
  r.remaining = data ? 2 : 1;
  r.answered = true;
  const uint64_t go_at = cycle + (knobs.go_delay >= 0 ? knobs.go_delay : rng_.below(knobs.data_jitter + 1));
  schedule(go_at, cqid, EV_GO);
  if (data) {
    const uint64_t data_at =
        cycle + (knobs.data_delay >= 0 ? knobs.data_delay : rng_.below(knobs.data_jitter + 1));
    schedule(data_at, cqid, EV_DATA);
  }
  return true;
}

bool HostModel::answer_write(uint32_t cqid, uint64_t cycle) {
  Request &r = requests_[cqid];
  LineInfo &li = info(r.line);
  if (li.pull || (li.snoop && !knobs.answer_behind_snoop && !(knobs.pull_behind_snoop && is_evict(r.op))))
    return false;

  const bool err = rng_.chance(knobs.wr_err);
  r.answered = true;
  r.remaining = 1;
  switch (r.op) {
    case iny::d2h_req::DirtyEvict:
    case iny::d2h_req::ItoMWr:
      if (err) ++stats.wr_err;
      queue_pull(err ? iny::h2d_rsp::GO_ERR_WritePull : iny::h2d_rsp::GO_WritePull, cqid, false);
      break;
    case iny::d2h_req::CleanEvict:
      // Once a snoop has taken the line, its CleanEvict data is dropped or discarded here.
      if (rng_.chance(knobs.clean_drop))
        queue_rsp(iny::h2d_rsp::GO_WritePull_Drop, cqid, iny::go_state::I, 0);
      else
        queue_pull(iny::h2d_rsp::GO_WritePull, cqid, false);
      break;
    case iny::d2h_req::WrInv:
      if (rng_.chance(knobs.wrinv_split)) {
        // WritePull, then GO-I or GO-Err once the data is in
        r.remaining = 2;
        r.go_state = err ? iny::go_state::Err : iny::go_state::I;
        if (err) ++stats.go_err;
        if (knobs.go_with_pull > 0 && rng_.chance(knobs.go_with_pull)) {
          queue_pull(iny::h2d_rsp::WritePull, cqid, false);
          queue_rsp(iny::h2d_rsp::GO, cqid, r.go_state, 0);
        } else {
          queue_pull(iny::h2d_rsp::WritePull, cqid, true);
        }
      } else if (err) {
        ++stats.wr_err;
        queue_pull(iny::h2d_rsp::GO_ERR_WritePull, cqid, false);
      } else {
        queue_pull(iny::h2d_rsp::GO_WritePull, cqid, false);
      }
      break;
    case iny::d2h_req::WOWrInv:
    case iny::d2h_req::WOWrInvF:
      if (err) {
        ++stats.wr_err;
        if (rng_.chance(knobs.extcmp_first)) {
          // ExtCmp, then GO_ERR_WritePull taken as the pull
          r.remaining = 2;
          r.pull_error = true;
          queue_rsp(iny::h2d_rsp::ExtCmp, cqid, iny::go_state::I, 0);
          follow(cycle + rng_.range(1, 16), cqid, EV_PULL);
        } else {
          queue_pull(iny::h2d_rsp::GO_ERR_WritePull, cqid, false);
        }
      } else {
        r.remaining = 2;
        if (rng_.chance(knobs.extcmp_first)) {
          queue_rsp(iny::h2d_rsp::ExtCmp, cqid, iny::go_state::I, 0);
          follow(cycle + rng_.range(1, 16), cqid, EV_PULL);
        } else {
          queue_pull(iny::h2d_rsp::Fast_GO_WritePull, cqid, false);
          follow(cycle + rng_.range(1, latency(true) / 2 + 1), cqid, EV_EXTCMP);
        }
      }
      break;
    default:  // CleanEvictNoData, CLFlush, CacheFlushed
      queue_rsp(iny::h2d_rsp::GO, cqid, iny::go_state::I, 0);
      break;
  }

  // The race where GO_WritePull overtook a snoop sent just before it: the snoop follows the pull
  // on the ports, while the pull is still active.
  if (is_evict(r.op) && snoops_enabled && rng_.chance(knobs.overtake)) {
    const double u = rng_.unit();
    if (snoop(r.line, u < 0.5 ? iny::h2d_req::SnpInv : iny::h2d_req::SnpData, true)) ++stats.overtakes;
  }
  return true;
}

void HostModel::queue_rsp(uint32_t opcode, uint32_t cqid, uint32_t go_state, uint32_t uqid) {
  const RspMsg msg{opcode, cqid, go_state, uqid, requests_[cqid].gen};
  HostFault *fault = match_fault(static_cast<int>(opcode), go_state, cqid);
  if (fault && fault->action == FaultAction::Drop) {
    abandon(cqid, uqid);
    return;
  }
  if (fault && fault->action == FaultAction::Delay) {
    delayed_.push_back({now_ + fault->delay, false, msg, DataMsg{}});
    return;
  }
  rsp_q_.push_back(msg);
  ++rsp_queued_;
  if (fault) {
    RspMsg copy = msg;
    copy.extra = true;
    delayed_.push_back({now_ + fault->delay, false, copy, DataMsg{}});
  }
}

void HostModel::queue_data(const DataMsg &msg) {
  HostFault *fault = match_fault(kFaultData, 0, msg.cqid);
  if (fault && fault->action == FaultAction::Drop) {
    abandon(msg.cqid, 0);
    return;
  }
  if (fault && fault->action == FaultAction::Delay) {
    delayed_.push_back({now_ + fault->delay, true, RspMsg{}, msg});
    return;
  }
  data_q_.push_back(msg);
  if (fault) {
    DataMsg copy = msg;
    copy.extra = true;
    delayed_.push_back({now_ + fault->delay, true, RspMsg{}, copy});
  }
}

// FAULTS
HostFault *HostModel::match_fault(int message, uint32_t go_state, uint32_t cqid) {
  for (HostFault &f : faults) {
    if (f.count == 0 || f.message != message) continue;
    if (message == iny::h2d_rsp::GO && f.go_state >= 0 && static_cast<uint32_t>(f.go_state) != go_state)
      continue;
    if (f.cqid >= 0 && static_cast<uint32_t>(f.cqid) != cqid) continue;
    if (f.count > 0) --f.count;
    ++f.caught;
    INY_TRACE("%llu host fault %d on class %d cqid %u\n", static_cast<unsigned long long>(now_),
              static_cast<int>(f.action), message, cqid);
    return &f;
  }
  return nullptr;
}

int HostModel::faults_caught() const {
  int caught = 0;
  for (const HostFault &f : faults) caught += f.caught;
  return caught;
}

// A dropped message leaves its request open in the block until recovery, so the host stops
// waiting for it. A dropped pull owes no data.
void HostModel::abandon(uint32_t cqid, uint32_t uqid) {
  Request &r = requests_[cqid];
  r.abandoned = true;
  trips_.erase(r.gen);
  auto pull = pulls_.find(uqid);
  if (uqid && pull != pulls_.end() && pull->second.cqid == cqid) {
    LineInfo &li = info(pull->second.line);
    if (li.pull == uqid) li.pull = 0;
    pulls_.erase(pull);
    --stats.pulls;
  }
}

// A raw GO_WritePull_Drop closes a CleanEvict and frees its line for the next request. For any other request it
// is illegal, the block leaves the tracker as it was, and the request still takes its legal answer.
void HostModel::retire_on_drop(uint32_t cqid) {
  if (cqid >= requests_.size() || !requests_[cqid].busy) return;
  if (requests_[cqid].op != iny::d2h_req::CleanEvict) return;
  release(cqid);
}

void HostModel::release_delayed(uint64_t cycle) {
  std::stable_sort(delayed_.begin(), delayed_.end(),
                   [](const Delayed &a, const Delayed &b) { return a.at < b.at; });
  while (!delayed_.empty() && delayed_.front().at <= cycle) {
    const Delayed d = delayed_.front();
    delayed_.erase(delayed_.begin());
    if (d.data) {
      data_q_.push_back(d.payload);
    } else {
      rsp_q_.push_back(d.rsp);
      ++rsp_queued_;
    }
  }
}

void HostModel::send_raw_rsp(uint32_t opcode, uint32_t cqid, uint32_t go_state, uint32_t uqid) {
  RspMsg msg{opcode, cqid, go_state, uqid, 0};
  msg.extra = true;
  rsp_q_.push_back(msg);
  ++rsp_queued_;
}

void HostModel::send_raw_data(uint32_t cqid, const uint8_t *data, bool poison) {
  DataMsg msg{};
  msg.cqid = cqid;
  memcpy(msg.data, data, kLineBytes);
  msg.poison = poison;
  msg.extra = true;
  data_q_.push_back(msg);
}

// The host expects the data of every pull it registers.
uint32_t HostModel::register_pull(uint32_t opcode, uint32_t cqid, bool follow_go_i) {
  Request &r = requests_[cqid];
  const uint32_t uqid = new_uqid();
  const bool discard = opcode == iny::h2d_rsp::GO_ERR_WritePull ||
                       (r.op == iny::d2h_req::CleanEvict && r.taken);
  pulls_[uqid] = {cqid, r.op, r.line, discard, follow_go_i, r.gen};
  auto trip = trips_.find(r.gen);
  if (trip != trips_.end()) ++trip->second.pulls;
  info(r.line).pull = uqid;
  ++stats.pulls;
  return uqid;
}

void HostModel::queue_pull(uint32_t opcode, uint32_t cqid, bool follow_go_i) {
  queue_rsp(opcode, cqid, iny::go_state::I, register_pull(opcode, cqid, follow_go_i));
}

void HostModel::run_event(const Timed &t, uint64_t cycle) {
  Request &r = requests_[t.cqid];
  if (!r.busy || r.gen != t.gen) return;
  switch (t.event) {
    case EV_READ:
      if (!answer_read(t.cqid, cycle)) blocked_.push_back(t);
      break;
    case EV_WRITE:
      if (!answer_write(t.cqid, cycle)) blocked_.push_back(t);
      break;
    case EV_GO:
      queue_rsp(iny::h2d_rsp::GO, t.cqid, r.go_state, 0);
      if (snoops_enabled && rng_.chance(knobs.go_snoop)) {
        const double u = rng_.unit();
        if (snoop(r.line, u < 0.34 ? iny::h2d_req::SnpInv
                                   : (u < 0.67 ? iny::h2d_req::SnpData : iny::h2d_req::SnpCur)))
          ++stats.go_snoop[std::min<uint32_t>(r.go_state, 4)];
      }
      break;
    case EV_DATA: {
      DataMsg msg;
      msg.cqid = t.cqid;
      memcpy(msg.data, r.data, kLineBytes);
      msg.poison = r.poison;
      msg.gen = r.gen;
      queue_data(msg);
      break;
    }
    case EV_EXTCMP:
      queue_rsp(iny::h2d_rsp::ExtCmp, t.cqid, iny::go_state::I, 0);
      break;
    case EV_GO_I:
      queue_rsp(iny::h2d_rsp::GO, t.cqid, r.go_state, 0);
      break;
    case EV_PULL:
      queue_pull(r.pull_error ? iny::h2d_rsp::GO_ERR_WritePull : iny::h2d_rsp::Fast_GO_WritePull,
                 t.cqid, false);
      break;
  }
}

void HostModel::message_done(uint32_t cqid, uint64_t gen, uint64_t cycle) {
  Request &r = requests_[cqid];
  if (!r.busy || r.gen != gen) return;
  if (--r.remaining) return;

  // answer times for the bandwidth bounds
  if (cycle >= window_start && cycle < window_end) {
    if (cqid < iny::kCqidReadEnd) {
      ++stats.window_reads;
      stats.window_read_cycles += cycle - r.issued;
    } else if (cqid >= iny::kCqidWriteBase && cqid < iny::kCqidClflushBase) {
      ++stats.window_writes;
      stats.window_write_cycles += cycle - r.issued;
    }
  }
  auto trip = trips_.find(gen);
  if (trip != trips_.end()) {
    trip->second.h2d_end = cycle;
    end_trip(gen);
  }
  release(cqid);
}

// A write CQID is held from its request to the later of its last H2D message and its pull data.
void HostModel::end_trip(uint64_t gen) {
  auto it = trips_.find(gen);
  const WriteTrip &trip = it->second;
  if (!trip.h2d_end || trip.pulls > 0) return;
  const uint64_t end = std::max(trip.h2d_end, trip.data_end);
  if (end >= window_start && end < window_end) {
    ++stats.window_write_trips;
    stats.window_write_trip_cycles += end - trip.issued;
  }
  trips_.erase(it);
}

void HostModel::release(uint32_t cqid) {
  Request &r = requests_[cqid];
  r.busy = false;
  if (r.op != iny::d2h_req::CacheFlushed) {
    LineInfo &li = info(r.line);
    if (li.cqid == static_cast<int>(cqid)) li.cqid = -1;
  }
}

// SNOOPS
bool HostModel::snoop(uint64_t line_addr, uint32_t opcode, bool behind_pull, uint64_t not_before) {
  LineInfo &li = info(line_addr);
  if ((li.snoop && !knobs.same_line_snoops) || (li.pull && !behind_pull)) return false;
  const uint32_t uqid = new_uqid();
  Snoop s;
  s.op = opcode;
  s.line = line_addr;
  s.measured = snoops_enabled;
  snoops_[uqid] = s;
  li.snoop = uqid;
  req_q_.push_back({uqid, opcode, line_addr, rsp_queued_, false, not_before});
  ++stats.snoops;
  return true;
}

void HostModel::snoop_all_held() {
  std::vector<uint64_t> held;
  for (const auto &entry : lines_)
    if (entry.second.sf != SF_I) held.push_back(entry.first);
  std::sort(held.begin(), held.end());
  sweep_.assign(held.begin(), held.end());
}

// The sweep goes out a few snoops at a time, because UQIDs and H2D Req credits are limited.
void HostModel::sweep_step() {
  while (!sweep_.empty() && static_cast<int>(req_q_.size()) < knobs.snoop_queue_max) {
    if (!snoop(sweep_.front(), iny::h2d_req::SnpInv)) {
      sweep_.push_back(sweep_.front());  // busy with a pull, try again later
      sweep_.pop_front();
      return;
    }
    sweep_.pop_front();
  }
}

void HostModel::pick_snoop(uint64_t cycle) {
  if (!snoops_enabled || !active_ || static_cast<int>(req_q_.size()) >= knobs.snoop_queue_max)
    return;
  if (!rng_.chance(knobs.snoop_rate)) return;

  uint64_t target = 0;
  bool found = false;
  const double u = rng_.unit();
  if (u < knobs.aim_fill) {
    for (int tries = 0; tries < 16 && !found; ++tries) {
      const Request &r = requests_[rng_.below(iny::kCqidReadEnd)];
      if (r.busy && r.read) {
        target = r.line;
        found = true;
      }
    }
  } else if (u < knobs.aim_fill + knobs.aim_evict) {
    for (int tries = 0; tries < 16 && !found; ++tries) {
      const Request &r = requests_[iny::kCqidWriteBase + rng_.below(64)];
      if (r.busy && is_evict(r.op) && !r.answered) {
        target = r.line;
        found = true;
      }
    }
  }
  if (!found && !recent_.empty() && knobs.recent_latest > 0) {
    // The newest entry is the last one until the list wraps, then the one before the next slot to write.
    const size_t size = recent_.size();
    const size_t end = recent_next_ ? recent_next_ : size;
    const size_t back = 1 + rng_.below(std::min(size, knobs.recent_latest));
    target = recent_[(end + size - back) % size].first;
    found = true;
  }
  if (!found && !recent_.empty()) {
    for (int tries = 0; tries < 8 && !found; ++tries) {
      const auto &entry = recent_[rng_.below(recent_.size())];
      if (entry.second + knobs.recent_window >= cycle) {
        target = entry.first;
        found = true;
      }
    }
  }
  if (!found) return;

  const double v = rng_.unit();
  const uint32_t op = v < knobs.snp_inv ? iny::h2d_req::SnpInv
                      : v < knobs.snp_inv + knobs.snp_data ? iny::h2d_req::SnpData
                                                           : iny::h2d_req::SnpCur;
  snoop(target, op);
}

void HostModel::finish_snoop(uint32_t uqid) {
  auto it = snoops_.find(uqid);
  LineInfo &li = info(it->second.line);
  if (li.snoop == uqid) li.snoop = 0;
  snoops_.erase(it);
}

void HostModel::on_d2h_rsp(uint32_t opcode, uint32_t uqid, uint64_t cycle) {
  auto it = snoops_.find(uqid);
  if (it == snoops_.end() || !it->second.accepted) {
    errors().fail(cycle, "host", "D2H Rsp opcode %u for uqid %u with no snoop outstanding", opcode,
                  uqid);
    return;
  }
  Snoop &s = it->second;
  if (s.rsp) {
    errors().fail(cycle, "host", "second D2H Rsp for snoop uqid %u", uqid);
    return;
  }
  if (opcode > iny::d2h_rsp::RspIFwdM) {
    errors().fail(cycle, "host", "D2H Rsp opcode %u out of range", opcode);
    return;
  }
  const bool invalid = opcode == iny::d2h_rsp::RspIHitI || opcode == iny::d2h_rsp::RspIHitSE ||
                       opcode == iny::d2h_rsp::RspIFwdM;
  if (s.op == iny::h2d_req::SnpInv && !invalid)
    errors().fail(cycle, "host", "SnpInv uqid %u line 0x%llx answered with opcode %u", uqid,
                  static_cast<unsigned long long>(s.line), opcode);
  if (s.op == iny::h2d_req::SnpData && opcode == iny::d2h_rsp::RspVHitV)
    errors().fail(cycle, "host", "SnpData uqid %u answered RspVHitV", uqid);

  ++stats.snoop_answers[std::min<uint32_t>(s.op, 2)][opcode];
  const uint32_t latency_cycles = static_cast<uint32_t>(rsp_first_valid_ - s.accept);
  s.clear = !fill_pending(s.line, s.accept, rsp_first_valid_);
  if (s.measured) {
    stats.snoop_lat_all.push_back(latency_cycles);
    if (s.clear) {
      stats.snoop_lat_clear.push_back(latency_cycles);
      stats.snoop_lat_min = std::min(stats.snoop_lat_min, latency_cycles);
    }
  }
  iny::SnoopRecord &record = snoop_log_[s.record];
  record.first_valid = rsp_first_valid_;
  record.sent = cycle;
  record.answer = opcode;
  record.answered = true;

  LineInfo &li = info(s.line);
  const Sf before = li.sf;
  // RspIHitI did not see a GO accepted after the snoop, so the block keeps what that GO gave.
  const bool missed_go = opcode == iny::d2h_rsp::RspIHitI && li.go_at > s.accept;
  if (invalid && !missed_go)
    li.sf = SF_I;
  else if (opcode == iny::d2h_rsp::RspSHitSE || opcode == iny::d2h_rsp::RspSFwdM)
    li.sf = SF_S;
  if ((before != SF_I && li.sf == SF_I) || (before == SF_E && li.sf == SF_S))
    li.snooped_away = true;
  if (invalid && li.cqid >= 0 && is_evict(requests_[li.cqid].op)) requests_[li.cqid].taken = true;

  s.rsp = true;
  s.fwd = opcode == iny::d2h_rsp::RspSFwdM || opcode == iny::d2h_rsp::RspIFwdM;
  if (s.data) {
    if (!s.fwd)
      errors().fail(cycle, "host", "snoop uqid %u got data but answered without Fwd", uqid);
    else
      apply(s.line, s.early, s.early_be);
  }
  if (!s.fwd || s.data) finish_snoop(uqid);
}

// D2H DATA
void HostModel::on_d2h_data(uint32_t uqid, const uint8_t *data, uint64_t be, bool bogus,
                            bool poison, uint64_t cycle) {
  (void)poison;
  auto pull = pulls_.find(uqid);
  if (pull != pulls_.end()) {
    const Pull p = pull->second;
    pulls_.erase(pull);
    ++stats.pull_data;
    auto trip = trips_.find(p.gen);
    if (trip != trips_.end()) {
      trip->second.data_end = cycle;
      --trip->second.pulls;
      end_trip(p.gen);
    }
    LineInfo &li = info(p.line);
    if (li.pull == uqid) li.pull = 0;
    if (bogus) {
      ++stats.bogus;
      if (!is_evict(p.op))
        errors().fail(cycle, "host", "Bogus data for %s pull uqid %u", req_name(p.op), uqid);
    }
    if (full_line_pull(p.op) && be != kFullLine)
      errors().fail(cycle, "host", "%s pull uqid %u with byte enables 0x%016llx", req_name(p.op),
                    uqid, static_cast<unsigned long long>(be));
    if (!bogus && !p.discard) apply(p.line, data, be);
    Request &r = requests_[p.cqid];
    if (p.follow_go_i && r.busy && r.gen == p.gen) follow(cycle + rng_.range(1, 8), p.cqid, EV_GO_I);
    return;
  }

  auto snp = snoops_.find(uqid);
  if (snp != snoops_.end() && snp->second.accepted) {
    Snoop &s = snp->second;
    if (s.data) {
      errors().fail(cycle, "host", "second D2H Data for snoop uqid %u", uqid);
      return;
    }
    if (bogus) errors().fail(cycle, "host", "Bogus data for snoop uqid %u", uqid);
    if (be != kFullLine)
      errors().fail(cycle, "host", "snoop data uqid %u with byte enables 0x%016llx", uqid,
                    static_cast<unsigned long long>(be));
    s.data = true;
    if (!s.rsp) {
      memcpy(s.early, data, kLineBytes);
      s.early_be = bogus ? 0 : be;
    } else if (!s.fwd) {
      errors().fail(cycle, "host", "D2H Data for snoop uqid %u answered without Fwd", uqid);
    } else {
      if (!bogus) apply(s.line, data, be);
      finish_snoop(uqid);
    }
    return;
  }
  errors().fail(cycle, "host", "D2H Data for uqid %u with no pull or snoop outstanding", uqid);
}

void HostModel::on_h2d_rsp(const RspMsg &msg, uint64_t cycle) {
  Request &r = requests_[msg.cqid];
  if (!r.busy || r.gen != msg.gen) return;
  if (msg.opcode == iny::h2d_rsp::GO && r.read) {
    r.go_done = true;
    if (r.fill >= 0) {
      fill_log_[r.fill].go = cycle;
      fill_log_[r.fill].go_state = msg.go_state;
    }
    LineInfo &li = info(r.line);
    li.go_at = cycle;
    if (r.data_done || r.op == iny::d2h_req::RdOwnNoData) fill_complete(r.fill, cycle);
    const bool is_own = r.op == iny::d2h_req::RdOwn || r.op == iny::d2h_req::RdOwnNoData;
    switch (msg.go_state) {
      case iny::go_state::M:
      case iny::go_state::E:
        li.sf = SF_E;
        if (knobs.recent_own || !is_own) note_recent(r.line, cycle);
        break;
      case iny::go_state::S:
        li.sf = SF_S;
        if (knobs.recent_own || !is_own) note_recent(r.line, cycle);
        break;
      default:
        li.sf = SF_I;
        break;
    }
  }
  message_done(msg.cqid, msg.gen, cycle);
}

// SAMPLE BEFORE THE EDGE
void HostModel::observe(uint64_t cycle, bool in_reset) {
  Viny_dcoh &t = dut_.top();
  if (in_reset) return;

  // block credits for H2D, counted before any use this cycle
  const int req_ret = t.h2d_req_credit_return;
  const int rsp_ret = t.h2d_rsp_credit_return;
  const int data_ret = t.h2d_data_credit_return;

  // H2D Rsp
  if (rsp_shown_ && t.h2d_rsp_ready) {
    last_progress_ = cycle;
    if (rsp_shown_ == 2 && rsp_q_[0].opcode == iny::h2d_rsp::WritePull && rsp_q_[1].opcode == iny::h2d_rsp::GO &&
        rsp_q_[0].cqid == rsp_q_[1].cqid)
      ++stats.pull_go_pairs;
    for (int lane = 0; lane < rsp_shown_; ++lane) {
      const RspMsg msg = rsp_q_.front();
      rsp_q_.pop_front();
      ++rsp_accepted_;
      --h2d_rsp_credits_;
      rsp_owed_.push_back(cycle);
      H2dRsp rec{lane, msg.opcode, msg.cqid, msg.go_state, msg.uqid, cycle};
      scoreboard_.h2d_rsp(rec);
      ++stats.h2d_rsp_ops[msg.opcode & 7];
      if (msg.opcode == iny::h2d_rsp::GO) ++stats.go_states[msg.go_state & 7];
      INY_TRACE("%llu h2d_rsp%d op %u cqid %u go %u uqid %u\n", static_cast<unsigned long long>(cycle),
                lane, msg.opcode, msg.cqid, msg.go_state, msg.uqid);
      note(cycle, Link::H2dRsp, msg.opcode, msg.cqid,
           msg.cqid < requests_.size() ? requests_[msg.cqid].line : 0);
      if (!msg.extra)
        on_h2d_rsp(msg, cycle);
      else if (msg.opcode == iny::h2d_rsp::GO_WritePull_Drop)
        retire_on_drop(msg.cqid);
    }
    rsp_shown_ = 0;
  }

  // H2D Data
  if (data_shown_ && t.h2d_data_ready) {
    last_progress_ = cycle;
    const DataMsg msg = data_q_.front();
    data_q_.pop_front();
    --h2d_data_credits_;
    data_owed_.push_back(cycle);
    data_shown_ = false;
    H2dData rec;
    rec.cqid = msg.cqid;
    memcpy(rec.data, msg.data, kLineBytes);
    rec.poison = msg.poison;
    rec.cycle = cycle;
    scoreboard_.h2d_data(rec);
    INY_TRACE("%llu h2d_data cqid %u poison %d\n", static_cast<unsigned long long>(cycle), msg.cqid,
              msg.poison);
    if (cycle >= window_start && cycle < window_end) ++window_h2d;
    const uint64_t owner = msg.cqid < requests_.size() ? requests_[msg.cqid].line : 0;
    note(cycle, Link::H2dData, 0, msg.cqid, owner, false, msg.data, msg.poison);
    if (!msg.extra) {
      Request &r = requests_[msg.cqid];
      if (r.busy && r.gen == msg.gen) {
        r.data_done = true;
        if (r.read && r.fill >= 0) fill_log_[r.fill].data = cycle;
        if (r.read && r.go_done) fill_complete(r.fill, cycle);
      }
      message_done(msg.cqid, msg.gen, cycle);
    }
  }

  // H2D Req
  if (req_shown_ && t.h2d_req_ready) {
    last_progress_ = cycle;
    const SnoopMsg msg = req_q_.front();
    req_q_.pop_front();
    --h2d_req_credits_;
    req_shown_ = false;
    Snoop &s = snoops_[msg.uqid];
    s.accepted = true;
    s.accept = cycle;
    s.record = snoop_log_.size();
    iny::SnoopRecord record;
    record.line = msg.line;
    record.bank = iny::bank_of(msg.line);
    record.opcode = msg.op;
    record.accept = cycle;
    snoop_log_.push_back(record);
    if (cycle >= window_start && cycle < window_end) ++stats.window_snoops;
    H2dReq rec{msg.op, msg.uqid, msg.line, cycle};
    scoreboard_.h2d_req(rec);
    note(cycle, Link::H2dReq, msg.op, msg.uqid, msg.line);
    INY_TRACE("%llu h2d_req op %u uqid %u line 0x%llx\n", static_cast<unsigned long long>(cycle), msg.op, msg.uqid,
              static_cast<unsigned long long>(msg.line));
  }

  // readies stay low until the link is active, and credits come within their bound
  if (!active_ && !rising_ && cycle > lost_at_ + kLinkSampleDelay &&
      (t.h2d_req_ready || t.h2d_rsp_ready || t.h2d_data_ready) && !early_ready_seen_) {
    errors().fail(cycle, "host", "H2D ready high while the link is not active");
    early_ready_seen_ = true;
  }
  if (active_) {
    rsp_low_ = t.h2d_rsp_ready ? 0 : rsp_low_ + 1;
    data_low_ = t.h2d_data_ready ? 0 : data_low_ + 1;
    if (rsp_low_ == kReadyLowMost + 1)
      errors().fail(cycle, "host", "h2d_rsp_ready low for more than %d cycles", kReadyLowMost);
    if (data_low_ == kReadyLowMost + 1)
      errors().fail(cycle, "host", "h2d_data_ready low for more than %d cycles", kReadyLowMost);
    for (int i = 0; i < rsp_ret && !rsp_owed_.empty(); ++i) rsp_owed_.pop_front();
    for (int i = 0; i < data_ret && !data_owed_.empty(); ++i) data_owed_.pop_front();
    if (!rsp_owed_.empty() && rsp_owed_.front() + kApplyBound < cycle) {
      errors().fail(cycle, "host", "H2D Rsp credit not returned within %llu cycles",
                    static_cast<unsigned long long>(kApplyBound));
      rsp_owed_.pop_front();
    }
    if (!data_owed_.empty() && data_owed_.front() + kApplyBound < cycle) {
      errors().fail(cycle, "host", "H2D Data credit not returned within %llu cycles",
                    static_cast<unsigned long long>(kApplyBound));
      data_owed_.pop_front();
    }
  }

  // Credits returned while the link is down mean nothing and are dropped, as the link layer would.
  // The block needs a few cycles to see link_up fall, so only later ones are an error.
  const bool returned = req_ret || rsp_ret || data_ret;
  const bool stale = !active_ && cycle <= lost_at_ + kLinkSampleDelay;
  if (returned && !active_ && (!rising_ || stale)) {
    if (!stale && !early_credit_seen_) {
      errors().fail(cycle, "host", "H2D credits returned while the link is down or recovering");
      early_credit_seen_ = true;
    }
  } else {
    h2d_req_credits_ += req_ret;
    h2d_rsp_credits_ += rsp_ret;
    h2d_data_credits_ += data_ret;
  }
  if (returned && !active_ && rising_ && !stale) {
    active_ = true;
    rising_ = false;
    rsp_low_ = data_low_ = 0;
    // the initial depth does not answer any transfer
    rsp_owed_.clear();
    data_owed_.clear();
    if (!credits_given_) give_credits(cycle);
  }
  // reported once per excursion above the depth
  const bool over_req = h2d_req_credits_ > kReqDepthBlock;
  const bool over_rsp = h2d_rsp_credits_ > kRspDepthBlock;
  const bool over_data = h2d_data_credits_ > kDataDepthBlock;
  if (over_req && !over_req_)
    errors().fail(cycle, "host", "block holds out %d H2D Req credits, more than its %d snoop trackers",
                  h2d_req_credits_, kReqDepthBlock);
  if (over_rsp && !over_rsp_)
    errors().fail(cycle, "host", "block holds out %d H2D Rsp credits, depth is %d", h2d_rsp_credits_,
                  kRspDepthBlock);
  if (over_data && !over_data_)
    errors().fail(cycle, "host", "block holds out %d H2D Data credits, depth is %d",
                  h2d_data_credits_, kDataDepthBlock);
  over_req_ = over_req;
  over_rsp_ = over_rsp;
  over_data_ = over_data;

  if (!active_) {
    d2h_req_credits_ += t.d2h_req_credit_return;
    d2h_rsp_credits_ += t.d2h_rsp_credit_return;
    d2h_data_credits_ += t.d2h_data_credit_return;
    return;
  }

  // D2H Req: lane rules, credits and stability
  const bool v0 = *dut_.d2h_req[0].valid, v1 = *dut_.d2h_req[1].valid;
  if (v1 && !v0) errors().fail(cycle, "host", "D2H Req lane 1 valid without lane 0");
  const int lanes = v0 + v1;
  if (lanes > d2h_req_credits_)
    errors().fail(cycle, "host", "D2H Req shows %d messages with %d credits", lanes,
                  d2h_req_credits_);
  for (int lane = 0; lane < 2; ++lane) {
    const D2hReqPins &p = dut_.d2h_req[lane];
    req_stable_[lane].sample(cycle, lane ? "D2H Req lane 1" : "D2H Req lane 0", *p.valid,
                             t.d2h_req_ready, {*p.opcode, *p.cqid, *p.addr});
  }
  if (lanes && t.d2h_req_ready) {
    last_progress_ = cycle;
    d2h_req_credits_ -= lanes;
    for (int lane = 0; lane < lanes; ++lane) {
      const D2hReqPins &p = dut_.d2h_req[lane];
      D2hReq rec{lane, *p.opcode, *p.cqid, *p.addr, cycle};
      scoreboard_.d2h_req(rec);
      ++stats.d2h_req_ops[rec.opcode & 15];
      INY_TRACE("%llu d2h_req%d %s cqid %u line 0x%llx\n", static_cast<unsigned long long>(cycle), lane,
                req_name(rec.opcode), rec.cqid, static_cast<unsigned long long>(rec.line));
      note(cycle, Link::D2hReq, rec.opcode, rec.cqid, rec.line);
      on_d2h_req(*p.opcode, *p.cqid, *p.addr, cycle);
      req_return_.push_back(cycle + 1 + rng_.below(knobs.credit_delay_max + 1));
    }
  }

  // D2H Rsp
  rsp_clock_.sample(cycle, d2h_rsp_credits_ > 0 && t.d2h_rsp_ready);
  if (t.d2h_rsp_valid && d2h_rsp_credits_ < 1)
    errors().fail(cycle, "host", "D2H Rsp valid with no credit");
  // snoop latency ends at the first cycle the answer is valid
  if (t.d2h_rsp_valid && !rsp_showing_) rsp_first_valid_ = cycle;
  rsp_showing_ = t.d2h_rsp_valid && !t.d2h_rsp_ready;
  rsp_stable_.sample(cycle, "D2H Rsp", t.d2h_rsp_valid, t.d2h_rsp_ready,
                     {t.d2h_rsp_opcode, t.d2h_rsp_uqid});
  if (t.d2h_rsp_valid && t.d2h_rsp_ready) {
    last_progress_ = cycle;
    --d2h_rsp_credits_;
    D2hRsp rec{t.d2h_rsp_opcode, t.d2h_rsp_uqid, cycle};
    scoreboard_.d2h_rsp(rec);
    INY_TRACE("%llu d2h_rsp op %u uqid %u\n", static_cast<unsigned long long>(cycle), rec.opcode,
              rec.uqid);
    {
      auto snp = snoops_.find(rec.uqid);
      note(cycle, Link::D2hRsp, rec.opcode, rec.uqid, snp == snoops_.end() ? 0 : snp->second.line);
    }
    on_d2h_rsp(t.d2h_rsp_opcode, t.d2h_rsp_uqid, cycle);
    rsp_return_.push_back(cycle + 1 + rng_.below(knobs.credit_delay_max + 1));
  }

  // D2H Data
  if (t.d2h_data_valid && d2h_data_credits_ < 1)
    errors().fail(cycle, "host", "D2H Data valid with no credit");
  {
    std::vector<uint64_t> payload{t.d2h_data_uqid, t.d2h_data_byte_en, t.d2h_data_bogus,
                                  t.d2h_data_poison};
    for (int i = 0; i < 16; ++i) payload.push_back(t.d2h_data_data[i]);
    data_stable_.sample(cycle, "D2H Data", t.d2h_data_valid, t.d2h_data_ready, payload);
  }
  if (t.d2h_data_valid && t.d2h_data_ready) {
    last_progress_ = cycle;
    --d2h_data_credits_;
    D2hData rec;
    rec.uqid = t.d2h_data_uqid;
    copy_wide(t.d2h_data_data.data(), rec.data);
    rec.byte_en = t.d2h_data_byte_en;
    rec.bogus = t.d2h_data_bogus;
    rec.poison = t.d2h_data_poison;
    rec.cycle = cycle;
    scoreboard_.d2h_data(rec);
    INY_TRACE("%llu d2h_data uqid %u be 0x%016llx bogus %d poison %d data %02x%02x%02x%02x\n",
              static_cast<unsigned long long>(cycle), rec.uqid,
              static_cast<unsigned long long>(rec.byte_en), rec.bogus, rec.poison, rec.data[0],
              rec.data[1], rec.data[2], rec.data[3]);
    if (cycle >= window_start && cycle < window_end) {
      ++window_d2h;
      if (pulls_.find(rec.uqid) == pulls_.end() && snoops_.find(rec.uqid) != snoops_.end())
        ++stats.window_snoop_data;
    }
    if (record) {
      auto pull = pulls_.find(rec.uqid);
      auto snp = snoops_.find(rec.uqid);
      const bool snoop_data = pull == pulls_.end() && snp != snoops_.end();
      const uint64_t owner = pull != pulls_.end() ? pull->second.line : (snoop_data ? snp->second.line : 0);
      note(cycle, Link::D2hData, snoop_data, rec.uqid, owner, rec.bogus, rec.data, rec.poison);
      events.back().byte_en = rec.byte_en;
    }
    on_d2h_data(rec.uqid, rec.data, rec.byte_en, rec.bogus, rec.poison, cycle);
    data_return_.push_back(cycle + 1 + rng_.below(knobs.credit_delay_max + 1));
  }

  // credits handed back this cycle
  d2h_req_credits_ += t.d2h_req_credit_return;
  d2h_rsp_credits_ += t.d2h_rsp_credit_return;
  d2h_data_credits_ += t.d2h_data_credit_return;
}

// DRIVE AFTER THE EDGE
void HostModel::drive(uint64_t cycle, bool in_reset) {
  Viny_dcoh &t = dut_.top();
  auto due = [cycle](std::deque<uint64_t> &q, int most) {
    int n = 0;
    while (n < most && !q.empty() && q.front() <= cycle) {
      q.pop_front();
      ++n;
    }
    return n;
  };
  if (in_reset || !active_) {
    t.h2d_req_valid = 0;
    t.h2d_rsp0_valid = t.h2d_rsp1_valid = 0;
    t.h2d_data_valid = 0;
    t.d2h_req_ready = t.d2h_rsp_ready = t.d2h_data_ready = 0;
    const bool giving = !in_reset && rising_;
    t.d2h_req_credit_return = giving ? due(req_return_, 2) : 0;
    t.d2h_rsp_credit_return = giving ? due(rsp_return_, 1) : 0;
    t.d2h_data_credit_return = giving ? due(data_return_, 1) : 0;
    return;
  }

  // answers
  now_ = cycle;
  const size_t retry = blocked_.size();
  for (size_t i = 0; i < retry; ++i) {
    const Timed ev = blocked_.front();
    blocked_.pop_front();
    run_event(ev, cycle);
  }
  while (!timed_.empty() && timed_.top().at <= cycle) {
    const Timed ev = timed_.top();
    timed_.pop();
    run_event(ev, cycle);
  }
  pick_snoop(cycle);
  sweep_step();
  release_delayed(cycle);

  // H2D Rsp, two lanes under one ready
  if (!rsp_shown_ && !rsp_q_.empty() && h2d_rsp_credits_ > 0 && cycle >= rsp_hold_until_ &&
      !rng_.chance(knobs.h2d_rsp_stall)) {
    rsp_shown_ = 1;
    if (rsp_q_.size() > 1 && h2d_rsp_credits_ > 1 && rng_.chance(knobs.rsp_two_lanes))
      rsp_shown_ = 2;
  }
  for (int lane = 0; lane < 2; ++lane) {
    H2dRspPins &p = dut_.h2d_rsp[lane];
    *p.valid = lane < rsp_shown_;
    if (lane < rsp_shown_) {
      const RspMsg &msg = rsp_q_[lane];
      *p.opcode = msg.opcode;
      *p.cqid = msg.cqid;
      *p.go_state = msg.go_state;
      *p.uqid = msg.uqid;
    }
  }

  // H2D Data
  if (!data_shown_ && !data_q_.empty() && h2d_data_credits_ > 0 &&
      !rng_.chance(knobs.h2d_data_stall))
    data_shown_ = true;
  t.h2d_data_valid = data_shown_;
  if (data_shown_) {
    const DataMsg &msg = data_q_.front();
    t.h2d_data_cqid = msg.cqid;
    copy_to_wide(msg.data, t.h2d_data_data.data());
    t.h2d_data_poison = msg.poison;
  }

  // H2D Req, only once every earlier H2D Rsp is accepted
  if (!req_q_.empty() && !req_q_.front().held && rsp_accepted_ < req_q_.front().barrier) {
    req_q_.front().held = true;
    ++stats.held_by_rule;
  }
  if (!req_shown_ && !req_q_.empty() && h2d_req_credits_ > 0 && rsp_accepted_ >= req_q_.front().barrier &&
      cycle >= req_q_.front().not_before && !rng_.chance(knobs.h2d_req_stall))
    req_shown_ = true;
  t.h2d_req_valid = req_shown_;
  if (req_shown_) {
    const SnoopMsg &msg = req_q_.front();
    t.h2d_req_opcode = msg.op;
    t.h2d_req_uqid = msg.uqid;
    t.h2d_req_addr = msg.line;
  }

  // D2H readies and credit returns
  t.d2h_req_ready = rng_.chance(knobs.req_ready);
  t.d2h_rsp_ready = rng_.chance(knobs.rsp_ready);
  t.d2h_data_ready = rng_.chance(knobs.data_ready);
  std::sort(req_return_.begin(), req_return_.end());
  std::sort(rsp_return_.begin(), rsp_return_.end());
  std::sort(data_return_.begin(), data_return_.end());
  if (knobs.hold_req_credits) {
    const int granted = due(req_return_, std::min(2, req_grants_));
    req_grants_ -= granted;
    t.d2h_req_credit_return = granted;
  } else {
    t.d2h_req_credit_return = due(req_return_, 2);
  }
  t.d2h_rsp_credit_return = knobs.hold_rsp_credits ? 0 : due(rsp_return_, 1);
  t.d2h_data_credit_return = due(data_return_, 1);
}

std::vector<iny::SnoopVerdict> HostModel::judge_snoops() const {
  return iny::judge_snoops(snoop_log_, fill_log_, rsp_clock_, timeout_dues());
}
