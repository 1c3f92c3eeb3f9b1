#ifndef INY_LOG_MODEL_H
#define INY_LOG_MODEL_H

#include <cstdint>
#include <vector>

namespace iny {

// ERROR CLASSES (interface, Error classes)
namespace err_class {
enum : int {
  EccCorrected = 0,
  EccUncorrectable = 1,
  PoisonReceived = 2,
  GoErr = 3,
  GoErrWritePull = 4,
  IllegalDrop = 5,
  IllegalMessage = 6,
  Timeout = 7,
  DirtyLost = 8,
  FlushError = 9,
};
}
constexpr int kErrClasses = 10;
constexpr uint32_t kCountMax = 0xFFFFFFFFu;
constexpr uint32_t kOrphanMax = 0x1FF;

// Register values of the error log, ORPHAN_COUNT and IRQ_STATUS as the register map defines them.
struct LogRegisters {
  uint32_t count[kErrClasses];
  uint32_t first_class;  // ERR_FIRST_CLASS as read
  uint32_t addr_lo;
  uint32_t addr_hi;
  uint32_t irq_status;
  uint32_t orphans;
};

// A tracker that timed out on a tick. A write tracker that holds no CQID is unbound and logs ID 4095.
struct Expired {
  uint32_t cqid = 0;
  bool bound = true;
  uint64_t line = 0;
};
constexpr uint32_t kUnboundId = 4095;

class ErrorLogModel {
 public:
  // One error event. id is a CQID or UQID, line the line address (byte address bits [51:6]) of the tracker,
  // snoop or line concerned, and cycle the cycle it reaches the log. Events of one cycle may come in any order.
  // Of several events of one class in one cycle the record takes the lowest source (err_source), and of two
  // without a source the first given.
  void event(int cls, uint64_t cycle, uint32_t id = 0, bool id_is_uqid = false, uint64_t line = 0,
             uint64_t order = kNoOrder);
  static constexpr uint64_t kNoOrder = ~0ull;
  void events(int cls, uint64_t count, uint64_t cycle);  // many events with no ID or address

  // TIMEOUT events of trackers of one source that time out on one tick. The source passes them one a cycle from
  // `cycle` on, lowest CQID first and unbound write trackers last. The order among unbound trackers is not
  // specified, so they keep the order given and the caller decides which one it expects first. Returns the
  // trackers in the order logged.
  std::vector<Expired> tick_timeouts(uint64_t source, uint64_t cycle, std::vector<Expired> trackers);
  static std::vector<Expired> tick_order(std::vector<Expired> trackers);

  // APB writes
  void clear_count(int cls) { count_[cls] = 0; }
  void clear_counts();
  void set_count(int cls, uint32_t value) { count_[cls] = value; }  // a counter that has run a long time
  void clear_first() { valid_ = false; }
  void clear_status(uint32_t mask) { status_ &= ~mask; }

  // ORPHAN_COUNT
  void orphaned(int n = 1);
  void orphan_freed(int n = 1);
  void recovery() { orphans_ = 0; }

  LogRegisters registers() const;
  uint32_t count(int cls) const { return count_[cls]; }
  uint32_t orphans() const { return orphans_; }

  // Name of the first register field that differs, nullptr when they all match.
  static const char *differs(const LogRegisters &expected, const LogRegisters &seen, int *cls);

 private:
  uint32_t count_[kErrClasses] = {};
  uint32_t status_ = 0;
  uint32_t orphans_ = 0;
  bool valid_ = false;
  int first_ = 0;
  uint32_t id_ = 0;
  bool uqid_ = false;
  uint64_t line_ = 0;
  uint64_t first_cycle_ = 0;
  uint64_t first_order_ = kNoOrder;
};

// SOURCES (interface, Error classes)
// From lowest to highest. Each source passes at most one event per cycle to the log.
namespace err_source {
enum : uint64_t {
  DataBank0 = 0,  // data banks 0 to 3 follow in order
  H2dInput = 4,
  ReadTrackers = 5,
  WriteTrackers = 6,
  SnoopTrackers = 7,
  WholeFlush = 8,
  ClflushTrackers = 9,
  CacheFlushed = 10,
  Sweep0 = 11,  // recovery sweep of banks 0 to 3 follows in order
};
}

}  // namespace iny

#endif
