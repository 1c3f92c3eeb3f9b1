#ifndef INY_APB_H
#define INY_APB_H

#include <deque>
#include <functional>

#include "iny_common.h"
#include "iny_dut.h"

class ApbDriver {
 public:
  using Done = std::function<void(uint32_t rdata, uint64_t cycle)>;

  explicit ApbDriver(Dut &dut) : dut_(dut) {}

  void write(uint32_t addr, uint32_t data, Done done = nullptr, uint8_t strb = 0xF);
  void read(uint32_t addr, Done done);
  bool idle() const { return ops_.empty() && phase_ == IDLE; }

  void observe(uint64_t cycle, bool in_reset);
  void drive(uint64_t cycle, bool in_reset);

  std::function<void(uint32_t addr, uint32_t data, uint8_t strb, uint64_t cycle)> on_write;  // every write done

 private:
  struct Op {
    bool write;
    uint32_t addr, data;
    uint8_t strb;
    Done done;
  };
  enum Phase { IDLE, SETUP, ACCESS };

  Dut &dut_;
  std::deque<Op> ops_;
  Phase phase_ = IDLE;
};

#endif
