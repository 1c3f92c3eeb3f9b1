#include "iny_log_model.h"

#include <algorithm>
#include <utility>

namespace iny {

namespace {

bool has_id(int cls) {
  return cls != err_class::EccUncorrectable && cls != err_class::DirtyLost && cls != err_class::FlushError;
}

}  // namespace

void ErrorLogModel::event(int cls, uint64_t cycle, uint32_t id, bool id_is_uqid, uint64_t line, uint64_t order) {
  if (cls < 0 || cls >= kErrClasses) return;
  if (count_[cls] != kCountMax) ++count_[cls];
  status_ |= 1u << cls;

  // a corrected error needs no follow-up, so it never loads the record
  if (cls == err_class::EccCorrected) return;
  const bool same_cycle = valid_ && first_cycle_ == cycle;
  const bool wins = same_cycle && (cls < first_ || (cls == first_ && order < first_order_));
  if (valid_ && !wins) return;
  valid_ = true;
  first_ = cls;
  first_cycle_ = cycle;
  first_order_ = order;
  id_ = has_id(cls) ? id & 0xFFF : 0;
  uqid_ = has_id(cls) && id_is_uqid;
  line_ = cls == err_class::FlushError ? 0 : line;
}

void ErrorLogModel::events(int cls, uint64_t count, uint64_t cycle) {
  for (uint64_t n = 0; n < count && count_[cls] != kCountMax; ++n) event(cls, cycle);
  if (count) status_ |= 1u << cls;
}

std::vector<Expired> ErrorLogModel::tick_order(std::vector<Expired> trackers) {
  std::stable_sort(trackers.begin(), trackers.end(), [](const Expired &a, const Expired &b) {
    if (a.bound != b.bound) return a.bound;
    return a.bound && a.cqid < b.cqid;
  });
  return trackers;
}

std::vector<Expired> ErrorLogModel::tick_timeouts(uint64_t source, uint64_t cycle, std::vector<Expired> trackers) {
  trackers = tick_order(std::move(trackers));
  for (size_t n = 0; n < trackers.size(); ++n) {
    const Expired &t = trackers[n];
    event(err_class::Timeout, cycle + n, t.bound ? t.cqid : kUnboundId, false, t.line, source);
  }
  return trackers;
}

void ErrorLogModel::clear_counts() {
  for (auto &count : count_) count = 0;
}

void ErrorLogModel::orphaned(int n) {
  orphans_ += static_cast<uint32_t>(n);
  if (orphans_ > kOrphanMax) orphans_ = kOrphanMax;
}

void ErrorLogModel::orphan_freed(int n) { orphans_ = orphans_ > static_cast<uint32_t>(n) ? orphans_ - n : 0; }

LogRegisters ErrorLogModel::registers() const {
  LogRegisters r{};
  for (int n = 0; n < kErrClasses; ++n) r.count[n] = count_[n];
  if (valid_) {
    const uint64_t addr = line_ << 6;
    r.first_class = 1u << 31 | static_cast<uint32_t>(first_) | (uqid_ ? 1u << 8 : 0) | id_ << 16;
    r.addr_lo = static_cast<uint32_t>(addr);
    r.addr_hi = static_cast<uint32_t>(addr >> 32) & 0xFFFFF;
  }
  r.irq_status = status_;
  r.orphans = orphans_;
  return r;
}

const char *ErrorLogModel::differs(const LogRegisters &expected, const LogRegisters &seen, int *cls) {
  for (int n = 0; n < kErrClasses; ++n) {
    if (expected.count[n] != seen.count[n]) {
      if (cls) *cls = n;
      return "ERR_COUNT";
    }
  }
  if (expected.first_class != seen.first_class) return "ERR_FIRST_CLASS";
  if (expected.addr_lo != seen.addr_lo) return "ERR_FIRST_ADDR_LO";
  if (expected.addr_hi != seen.addr_hi) return "ERR_FIRST_ADDR_HI";
  if (expected.irq_status != seen.irq_status) return "IRQ_STATUS";
  if (expected.orphans != seen.orphans) return "ORPHAN_COUNT";
  return nullptr;
}

}  // namespace iny
