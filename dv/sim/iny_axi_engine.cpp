#include "iny_axi_engine.h"

#include <algorithm>
#include <set>

#include "iny_scoreboard.h"

// BURST ADDRESSING
uint64_t axi_beat_addr(const AxiBurst &burst, int n) {
  const uint64_t bytes = 1ull << burst.size;
  const uint64_t aligned = burst.addr & ~(bytes - 1);
  switch (burst.burst) {
    case 0:
      return burst.addr;
    case 2: {
      const uint64_t total = bytes * (burst.len + 1u);
      const uint64_t lower = burst.addr & ~(total - 1);
      uint64_t addr = burst.addr + n * bytes;
      if (addr >= lower + total) addr -= total;
      return addr;
    }
    default:
      return n == 0 ? burst.addr : aligned + n * bytes;
  }
}

uint64_t axi_beat_lanes(const AxiBurst &burst, int n) {
  const uint64_t bytes = 1ull << burst.size;
  const uint64_t addr = axi_beat_addr(burst, n);
  const int low = static_cast<int>(addr & 63);
  const int high = static_cast<int>(((addr & ~(bytes - 1)) & 63) + bytes - 1);
  uint64_t mask = 0;
  for (int i = low; i <= high; ++i) mask |= 1ull << i;
  return mask;
}

int axi_burst_lines(const AxiBurst &burst) {
  std::set<uint64_t> lines;
  for (int n = 0; n <= burst.len; ++n) lines.insert(axi_beat_addr(burst, n) >> 6);
  return static_cast<int>(lines.size());
}

// ENGINE
AxiEngine::AxiEngine(int port, AxiPins &pins, Scoreboard &scoreboard, uint64_t seed)
    : port_(port), pins_(pins), scoreboard_(scoreboard), rng_(seed) {
  memset(r_data_, 0, sizeof(r_data_));
}

bool AxiEngine::idle() const {
  return reads_in_flight_ == 0 && writes_in_flight_ == 0 && reads_.empty() && writes_.empty() &&
         w_queue_.empty() && !ar_shown_ && !aw_shown_;
}

std::vector<uint64_t> AxiEngine::lines_of(const AxiBurst &burst) {
  std::vector<uint64_t> lines;
  for (int n = 0; n <= burst.len; ++n) {
    const uint64_t line = axi_beat_addr(burst, n) >> 6;
    if (std::find(lines.begin(), lines.end(), line) == lines.end()) lines.push_back(line);
  }
  return lines;
}

// Operations cut by a block reset are never answered.
void AxiEngine::block_reset() {
  if (on_line_close) {
    for (const auto &q : read_out_)
      for (const ReadOut &out : q)
        for (uint64_t line : lines_of(out.burst))
          if (std::find(out.closed.begin(), out.closed.end(), line) == out.closed.end())
            on_line_close(line, out.accept, 0, false);
    for (const auto &q : write_out_)
      for (const WriteOut &out : q)
        for (uint64_t line : out.owned) on_line_close(line, out.accept, 0, false);
  }
  for (auto &q : read_out_) q.clear();
  for (auto &q : write_out_) q.clear();
  w_queue_.clear();
  ar_shown_ = aw_shown_ = w_shown_ = false;
  reads_in_flight_ = writes_in_flight_ = 0;
  r_held_ = b_held_ = false;
}

void AxiEngine::check_stable(uint64_t cycle) {
  AxiPins &p = pins_;
  if (r_held_) {
    if (!*p.rvalid)
      errors().fail(cycle, "axi", "port %d rvalid dropped before rready", port_);
    else if (*p.rid != r_id_ || *p.rresp != r_resp_ || *p.rlast != r_last_ ||
             memcmp(p.rdata->data(), r_data_, sizeof(r_data_)) != 0)
      errors().fail(cycle, "axi", "port %d R payload changed while stalled", port_);
  }
  if (b_held_) {
    if (!*p.bvalid)
      errors().fail(cycle, "axi", "port %d bvalid dropped before bready", port_);
    else if (*p.bid != b_id_ || *p.bresp != b_resp_)
      errors().fail(cycle, "axi", "port %d B payload changed while stalled", port_);
  }
  r_held_ = *p.rvalid && !*p.rready;
  b_held_ = *p.bvalid && !*p.bready;
  r_id_ = *p.rid;
  r_resp_ = *p.rresp;
  r_last_ = *p.rlast;
  memcpy(r_data_, p.rdata->data(), sizeof(r_data_));
  b_id_ = *p.bid;
  b_resp_ = *p.bresp;
}

void AxiEngine::observe(uint64_t cycle, bool in_reset) {
  AxiPins &p = pins_;
  if (in_reset) {
    r_held_ = b_held_ = false;
    if (*p.rvalid && *p.rready) errors().fail(cycle, "axi", "port %d R transfer in reset", port_);
    if (*p.bvalid && *p.bready) errors().fail(cycle, "axi", "port %d B transfer in reset", port_);
    return;
  }
  check_stable(cycle);

  const bool r_fire = *p.rvalid && *p.rready;
  const bool b_fire = *p.bvalid && *p.bready;
  const bool ar_fire = ar_shown_ && *p.arready;
  const bool aw_fire = aw_shown_ && *p.awready;
  const bool w_fire = w_shown_ && *p.wready;
  if (ar_shown_ && !ar_fire) ++stats.ar_waits;
  if (aw_shown_ && !aw_fire) ++stats.aw_waits;
  if (r_fire || b_fire || ar_fire || aw_fire || w_fire) last_progress_ = cycle;

  // R and B before AR and AW: a response never belongs to a request of the same cycle
  if (r_fire) {
    ++stats.r;
    const int id = *p.rid;
    AxiR beat;
    beat.port = port_;
    beat.id = id;
    copy_wide(p.rdata->data(), beat.data);
    beat.resp = *p.rresp;
    beat.last = *p.rlast;
    beat.cycle = cycle;
    if (beat.resp == 2) ++stats.r_slverr;
    if (beat.resp == 1) errors().fail(cycle, "axi", "port %d R id %d EXOKAY", port_, id);
    auto &q = read_out_[id];
    if (q.empty()) {
      errors().fail(cycle, "axi", "port %d R id %d with no read outstanding", port_, id);
    } else {
      ReadOut &out = q.front();
      ++out.seen;
      const uint64_t line = axi_beat_addr(out.burst, out.seen - 1) >> 6;
      if (std::find(out.closed.begin(), out.closed.end(), line) == out.closed.end()) {
        out.closed.push_back(line);
        if (on_line_close) on_line_close(line, out.accept, cycle, beat.resp == 2);
      }
      const bool expect_last = out.seen == out.beats;
      if (beat.last != expect_last)
        errors().fail(cycle, "axi", "port %d R id %d beat %d of %d has rlast %d", port_, id,
                      out.seen, out.beats, beat.last);
      if (beat.last || expect_last) {
        q.pop_front();
        --reads_in_flight_;
      }
    }
    scoreboard_.r(beat);
    if (on_r) on_r(beat);
    INY_TRACE("%llu p%d R id %d resp %u last %d\n", static_cast<unsigned long long>(cycle), port_, id,
              beat.resp, beat.last);
  }

  if (b_fire) {
    ++stats.b;
    const int id = *p.bid;
    AxiB beat{port_, static_cast<uint32_t>(id), *p.bresp, cycle};
    if (beat.resp == 2) ++stats.b_slverr;
    if (beat.resp == 1) errors().fail(cycle, "axi", "port %d B id %d EXOKAY", port_, id);
    auto &q = write_out_[id];
    if (q.empty()) {
      errors().fail(cycle, "axi", "port %d B id %d with no write outstanding", port_, id);
    } else {
      if (!q.front().aw_done || !q.front().w_done)
        errors().fail(cycle, "axi", "port %d B id %d before its AW and last W", port_, id);
      if (on_line_close)
        for (uint64_t line : q.front().owned) on_line_close(line, q.front().accept, cycle, beat.resp == 2);
      q.pop_front();
      --writes_in_flight_;
    }
    scoreboard_.b(beat);
    if (on_b) on_b(beat);
    INY_TRACE("%llu p%d B id %d resp %u\n", static_cast<unsigned long long>(cycle), port_, id, beat.resp);
  }

  if (ar_fire) {
    ++stats.ar;
    if (!stats.first_ar_cycle) stats.first_ar_cycle = cycle;
    read_out_[ar_burst_.id].push_back({ar_burst_.len + 1, 0, ar_burst_, cycle, {}});
    if (on_line_open)
      for (uint64_t line : lines_of(ar_burst_)) on_line_open(line, cycle);
    AxiAr beat{port_, ar_burst_.id, ar_burst_.addr, ar_burst_.len, ar_burst_.size,
               ar_burst_.burst, ar_burst_.lock, cycle};
    scoreboard_.ar(beat);
    if (on_ar) on_ar(ar_burst_, cycle);
    INY_TRACE("%llu p%d AR id %u addr 0x%llx len %u size %u burst %u lock %d\n",
              static_cast<unsigned long long>(cycle), port_, beat.id,
              static_cast<unsigned long long>(beat.addr), beat.len, beat.size, beat.burst, beat.lock);
    ar_shown_ = false;
  }

  if (aw_fire) {
    ++stats.aw;
    if (!stats.first_aw_cycle) stats.first_aw_cycle = cycle;
    for (WriteOut &out : write_out_[aw_burst_.id]) {
      if (out.serial != aw_serial_) continue;
      out.aw_done = true;
      out.accept = cycle;
      if (aw_burst_.user == iny::write_class::Ownership) out.owned = lines_of(aw_burst_);
      if (on_line_open)
        for (uint64_t line : out.owned) on_line_open(line, cycle);
    }
    AxiAw beat{port_, aw_burst_.id, aw_burst_.addr, aw_burst_.len, aw_burst_.size,
               aw_burst_.burst, aw_burst_.lock, cycle, aw_burst_.user};
    scoreboard_.aw(beat);
    if (on_aw) on_aw(aw_burst_, cycle);
    INY_TRACE("%llu p%d AW id %u addr 0x%llx len %u size %u burst %u lock %d user %u\n",
              static_cast<unsigned long long>(cycle), port_, beat.id,
              static_cast<unsigned long long>(beat.addr), beat.len, beat.size, beat.burst, beat.lock,
              beat.user);
    aw_shown_ = false;
  }

  if (w_fire) {
    ++stats.w;
    WriteQueued &front = w_queue_.front();
    const WriteBeat &data = front.burst.beats[front.next];
    AxiW beat;
    beat.port = port_;
    memcpy(beat.data, data.data, kLineBytes);
    beat.strb = data.strb;
    beat.last = front.next == front.burst.len;
    beat.cycle = cycle;
    scoreboard_.w(beat);
    INY_TRACE("%llu p%d W strb 0x%016llx data %02x%02x%02x%02x last %d\n",
              static_cast<unsigned long long>(cycle), port_, static_cast<unsigned long long>(beat.strb),
              beat.data[0], beat.data[1], beat.data[2], beat.data[3], beat.last);
    w_shown_ = false;
    if (beat.last) {
      for (WriteOut &out : write_out_[front.burst.id])
        if (out.serial == front.serial) out.w_done = true;
      w_queue_.pop_front();
    } else {
      ++front.next;
    }
  }
}

void AxiEngine::drive(uint64_t cycle, bool in_reset) {
  AxiPins &p = pins_;
  if (in_reset) {
    *p.arvalid = *p.awvalid = *p.wvalid = 0;
    *p.rready = *p.bready = 0;
    return;
  }
  if (refill && !stop_traffic) refill(*this, cycle);

  if (!reads_.empty() && reads_in_flight_ >= knobs.max_reads) ++stats.read_limited;
  if (!writes_.empty() && writes_in_flight_ >= knobs.max_writes) ++stats.write_limited;

  // AR
  if (!ar_shown_ && !reads_.empty() && reads_in_flight_ < knobs.max_reads &&
      !rng_.chance(knobs.ar_gap)) {
    ar_burst_ = reads_.front();
    reads_.pop_front();
    ar_shown_ = true;
    ++reads_in_flight_;
  }
  *p.arvalid = ar_shown_;
  if (ar_shown_) {
    *p.arid = ar_burst_.id;
    *p.araddr = ar_burst_.addr;
    *p.arlen = ar_burst_.len;
    *p.arsize = ar_burst_.size;
    *p.arburst = ar_burst_.burst;
    *p.arlock = ar_burst_.lock;
  }

  // AW, and its beats join the W queue at once
  if (!aw_shown_ && !writes_.empty() && writes_in_flight_ < knobs.max_writes &&
      !rng_.chance(knobs.aw_gap)) {
    aw_burst_ = writes_.front();
    writes_.pop_front();
    aw_shown_ = true;
    ++writes_in_flight_;
    aw_serial_ = write_serial_++;
    write_out_[aw_burst_.id].push_back({aw_serial_, false, false, 0, {}});
    w_queue_.push_back({aw_burst_, aw_serial_, 0});
  }
  *p.awvalid = aw_shown_;
  if (aw_shown_) {
    *p.awid = aw_burst_.id;
    *p.awaddr = aw_burst_.addr;
    *p.awlen = aw_burst_.len;
    *p.awsize = aw_burst_.size;
    *p.awburst = aw_burst_.burst;
    *p.awlock = aw_burst_.lock;
    *p.awuser = aw_burst_.user;
  }

  // W
  if (!w_shown_ && !w_queue_.empty() && !rng_.chance(knobs.w_gap)) w_shown_ = true;
  *p.wvalid = w_shown_;
  if (w_shown_) {
    const WriteQueued &front = w_queue_.front();
    const WriteBeat &beat = front.burst.beats[front.next];
    copy_to_wide(beat.data, p.wdata->data());
    *p.wstrb = beat.strb;
    *p.wlast = front.next == front.burst.len;
  }

  *p.rready = rng_.chance(knobs.r_ready);
  *p.bready = rng_.chance(knobs.b_ready);
}
