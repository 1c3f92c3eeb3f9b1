#ifndef INY_AXI_ENGINE_H
#define INY_AXI_ENGINE_H

#include <array>
#include <deque>
#include <functional>
#include <vector>

#include "iny_common.h"
#include "iny_dut.h"

class Scoreboard;
struct AxiR;
struct AxiB;

struct WriteBeat {
  uint8_t data[kLineBytes];
  uint64_t strb;
};

struct AxiBurst {
  bool write = false;
  uint8_t id = 0;
  uint64_t addr = 0;
  uint8_t len = 0;    // beats minus one
  uint8_t size = 6;   // log2 bytes per beat
  uint8_t burst = 1;  // FIXED 0, INCR 1, WRAP 2
  bool lock = false;
  uint8_t user = 0;   // write class
  std::vector<WriteBeat> beats;
};

// Byte lanes of beat n on the 64-byte data bus, and the address of that beat.
uint64_t axi_beat_addr(const AxiBurst &burst, int n);
uint64_t axi_beat_lanes(const AxiBurst &burst, int n);
int axi_burst_lines(const AxiBurst &burst);

struct EngineKnobs {
  double ar_gap = 0.0;       // chance of not presenting a ready AR
  double aw_gap = 0.0;
  double w_gap = 0.0;
  double r_ready = 1.0;      // chance rready is high in a cycle
  double b_ready = 1.0;
  int max_reads = 64;        // bursts outstanding
  int max_writes = 32;
};

struct EngineStats {
  uint64_t ar = 0, aw = 0, w = 0, r = 0, b = 0;
  uint64_t r_slverr = 0, b_slverr = 0;
  uint64_t first_ar_cycle = 0, first_aw_cycle = 0;
  uint64_t ar_waits = 0, aw_waits = 0;        // cycles a shown request waited for ready
  uint64_t read_limited = 0, write_limited = 0;  // cycles held back by the outstanding limit
};

class AxiEngine {
 public:
  using Refill = std::function<void(AxiEngine &, uint64_t cycle)>;

  AxiEngine(int port, AxiPins &pins, Scoreboard &scoreboard, uint64_t seed);

  void observe(uint64_t cycle, bool in_reset);
  void drive(uint64_t cycle, bool in_reset);
  void block_reset();

  void push(const AxiBurst &burst) { (burst.write ? writes_ : reads_).push_back(burst); }
  int queued() const { return static_cast<int>(reads_.size() + writes_.size()); }
  int reads_queued() const { return static_cast<int>(reads_.size()); }
  int writes_queued() const { return static_cast<int>(writes_.size()); }
  bool idle() const;
  int reads_in_flight() const { return reads_in_flight_; }
  int writes_in_flight() const { return writes_in_flight_; }
  uint64_t last_progress() const { return last_progress_; }

  int port() const { return port_; }
  Rng &rng() { return rng_; }
  EngineKnobs knobs;
  Refill refill;
  std::function<void(const AxiR &)> on_r;  // every R beat, after the checks
  std::function<void(const AxiBurst &, uint64_t cycle)> on_ar;  // every AR handshake
  std::function<void(const AxiBurst &, uint64_t cycle)> on_aw;
  std::function<void(const AxiB &)> on_b;
  // line operations that can hold a read tracker: read lines, and the lines of ownership writes
  std::function<void(uint64_t line, uint64_t accept)> on_line_open;
  std::function<void(uint64_t line, uint64_t accept, uint64_t cycle, bool failed)> on_line_close;
  EngineStats stats;
  bool stop_traffic = true;

 private:
  struct ReadOut {
    int beats;
    int seen;
    AxiBurst burst;
    uint64_t accept;
    std::vector<uint64_t> closed;  // lines whose first beat has come
  };
  struct WriteOut {
    uint64_t serial;
    bool aw_done;
    bool w_done;
    uint64_t accept = 0;
    std::vector<uint64_t> owned;   // lines of an ownership write, from its AW
  };
  struct WriteQueued {
    AxiBurst burst;
    uint64_t serial;
    int next;
  };

  void check_stable(uint64_t cycle);
  static std::vector<uint64_t> lines_of(const AxiBurst &burst);

  int port_;
  AxiPins &pins_;
  Scoreboard &scoreboard_;
  Rng rng_;

  std::deque<AxiBurst> reads_, writes_;
  bool ar_shown_ = false, aw_shown_ = false, w_shown_ = false;
  AxiBurst ar_burst_, aw_burst_;
  std::deque<WriteQueued> w_queue_;  // W beats follow AW order
  std::array<std::deque<ReadOut>, kAxiIds> read_out_;
  std::array<std::deque<WriteOut>, kAxiIds> write_out_;
  uint64_t write_serial_ = 0;
  uint64_t aw_serial_ = 0;

  int reads_in_flight_ = 0, writes_in_flight_ = 0;
  uint64_t last_progress_ = 0;

  // last cycle's outputs for the stability rule
  bool r_held_ = false, b_held_ = false;
  uint8_t r_id_ = 0, r_resp_ = 0, r_last_ = 0, b_id_ = 0, b_resp_ = 0;
  uint32_t r_data_[16];
};

#endif
