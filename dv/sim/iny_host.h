#ifndef INY_HOST_H
#define INY_HOST_H

#include <array>
#include <deque>
#include <map>
#include <queue>
#include <set>
#include <unordered_map>
#include <vector>

#include "iny_common.h"
#include "iny_dut.h"
#include "iny_snoop_bound.h"

class Scoreboard;

struct HostKnobs {
  // answer latency, negative draws 200..900 ns
  double lat_ns = -1.0;
  double wr_lat_ns = -1.0;
  int data_jitter = 8;            // cycles between GO and data, either order

  // answers
  double go_err = 0.0;            // GO-Err on reads
  double wr_err = 0.0;            // GO_ERR_WritePull on writes that allow it
  double poison = 0.0;            // H2D Data with poison
  double go_i = 0.05;             // RdAny and RdShared answered GO-I
  double go_s = 0.15;             // RdAny answered GO-S
  double go_m = 0.25;             // RdAny and RdOwn answered GO-M, otherwise GO-E
  double clean_drop = 0.5;        // CleanEvict answered GO_WritePull_Drop
  double wrinv_split = 0.5;       // WrInv answered WritePull, then GO-I
  double go_with_pull = 0.0;      // split WrInv: GO-I or GO-Err queued right behind the WritePull
  double extcmp_first = 0.3;      // ExtCmp ahead of Fast_GO_WritePull

  // snoops
  double snoop_rate = 0.0;        // chance per cycle
  double snp_inv = 0.4;
  double snp_data = 0.35;         // rest SnpCur
  double aim_fill = 0.0;          // share aimed at lines with a read outstanding
  double aim_evict = 0.0;         // share aimed at evicts waiting for their pull, the rest
                                  // at lines given out recently
  uint64_t recent_window = 4096;
  bool recent_any_request = false;  // recent lines include every D2H request line
  bool recent_own = true;         // lines given out to ownership writes count as recent
  size_t recent_latest = 0;       // aim at one of this many latest recent lines, 0 for any within the window
  double go_snoop = 0.0;          // a GO followed at once by a snoop of its line
  double overtake = 0.0;          // an evict pull followed at once by a snoop of its line
  int snoop_queue_max = 8;

  // flow control
  int req_depth = 32;             // D2H buffers, also the credits returned
  int rsp_depth = 16;
  int data_depth = 16;
  int credit_delay_max = 0;       // extra cycles before a freed entry returns its credit
  double req_ready = 1.0;         // chance D2H ready is high in a cycle
  double rsp_ready = 1.0;
  double data_ready = 1.0;
  double h2d_req_stall = 0.0;     // chance a sender holds back a message in a cycle
  double h2d_rsp_stall = 0.0;
  double h2d_data_stall = 0.0;
  double rsp_two_lanes = 0.8;

  // directed control
  bool hold_answers = false;      // new requests wait for release_answers()
  bool hold_req_credits = false;  // D2H Req credits owed to the block stay with the host
  bool hold_rsp_credits = false;  // D2H Rsp credits, the same
  bool hold_writes = false;       // new write-tracker requests wait for release_answers(), reads are answered
  int go_delay = -1;              // fixed cycles from the answer to the GO, negative draws the jitter
  int data_delay = -1;            // same for the H2D Data
  bool pull_behind_snoop = false; // answer an evict while a snoop of its line is still open
  bool same_line_snoops = false;  // send a snoop while another snoop of its line is still open
  bool answer_behind_snoop = false;  // answer any request while a snoop of its line is still open
  bool hold_follow = false;       // the second H2D Rsp of a write answer waits for release_follow()
};

// H2D message faults. A fault catches one message class (an H2D Rsp opcode, or H2D Data), for GO
// optionally one state, on one CQID or on any.
enum class FaultAction : uint8_t { Drop, Delay, Duplicate };
constexpr int kFaultData = 7;  // message class of H2D Data, after the seven H2D Rsp opcodes

struct HostFault {
  FaultAction action = FaultAction::Drop;
  int message = 0;                // H2D Rsp opcode or kFaultData
  int go_state = -1;              // GO only, negative for every state
  int cqid = -1;                  // negative for every CQID
  int count = 1;                  // messages still to catch, negative for all
  uint64_t delay = 0;             // Delay: extra cycles, Duplicate: cycles between the copies
  int caught = 0;
};

// Parses ACTION:CLASS[:cqid=N][:count=N][:delay=N], for example delay:GO-M:count=1:delay=900.
bool parse_host_fault(const char *text, HostFault *out);
std::vector<HostFault> &host_fault_defaults();  // faults given on the command line

// Link messages kept for directed checks when HostModel::record is set.
enum class Link : uint8_t { D2hReq, D2hRsp, D2hData, H2dReq, H2dRsp, H2dData };

struct LinkEvent {
  uint64_t cycle;
  Link channel;
  uint32_t opcode;                // D2H Data: 1 for snoop data, 0 for pull data
  uint32_t id;                    // CQID or UQID
  uint64_t line;
  bool bogus;
  bool poison;
  uint8_t data[kLineBytes];
  uint64_t byte_en = 0;           // D2H Data only
};

struct HostStats {
  uint64_t reads = 0, writes = 0, snoops = 0, pulls = 0, pull_data = 0, bogus = 0;
  uint64_t go_err = 0, wr_err = 0, poison = 0;
  uint64_t go_snoop[5] = {0, 0, 0, 0, 0};   // GO then a snoop of its line, per GO state
  uint64_t d2h_req_ops[16] = {};
  uint64_t h2d_rsp_ops[8] = {};
  uint64_t go_states[8] = {};
  uint64_t snoop_answers[3][8] = {};        // per snoop opcode and D2H Rsp opcode
  uint64_t overtakes = 0;
  uint64_t pull_go_pairs = 0;               // WritePull on lane 0 and GO of its tracker on lane 1 in one cycle
  uint64_t held_by_rule = 0;                // snoops that waited for an earlier H2D Rsp
  int most_open_writes = 0;                 // write-tracker CQIDs open at once, at most
  uint64_t window_reads = 0, window_read_cycles = 0;    // read CQIDs answered in the window, D2H Req to last H2D
  uint64_t window_writes = 0, window_write_cycles = 0;  // write-tracker CQIDs, the same
  uint64_t window_snoop_data = 0;                       // D2H Data lines that answer snoops
  uint64_t window_write_trips = 0, window_write_trip_cycles = 0;  // write CQIDs, D2H Req to the later of the
                                                                  // last H2D message and the pull data
  uint64_t window_fills = 0, window_data_fills = 0;     // read-class D2H Req, those with H2D Data
  uint64_t window_dirty_victims = 0;                    // DirtyEvict D2H Req
  uint64_t window_req_ops[16] = {};                     // D2H Req per opcode
  uint64_t window_snoops = 0;                           // H2D Req transfers
  std::vector<uint32_t> snoop_lat_clear;    // no fill pending from accept to answer
  std::vector<uint32_t> snoop_lat_all;      // H2D Req transfer to first D2H Rsp valid
  uint32_t snoop_lat_min = UINT32_MAX;      // no fill pending
};

class HostModel {
 public:
  HostModel(Dut &dut, Scoreboard &scoreboard, uint64_t seed);

  void observe(uint64_t cycle, bool in_reset);
  void drive(uint64_t cycle, bool in_reset);

  void link_lost(uint64_t cycle);       // block reset or link down: nothing outstanding survives
  void link_rising(uint64_t cycle);
  bool link_active() const { return active_; }
  bool idle() const;
  uint64_t last_progress() const { return last_progress_; }

  // memory image, a deterministic function of seed and line until written
  void line(uint64_t line, uint8_t *out) const;
  void initial_line(uint64_t line, uint8_t *out) const;

  void give_credits(uint64_t cycle);
  void snoop_all_held();                // SnpInv every line the snoop filter holds
  bool snoop(uint64_t line, uint32_t opcode, bool behind_pull = false, uint64_t not_before = 0);

  // snoop latency bounds, from what the ports showed
  std::vector<iny::SnoopVerdict> judge_snoops() const;
  const std::vector<iny::SnoopRecord> &snoop_records() const { return snoop_log_; }
  const std::vector<iny::FillRecord> &fill_records() const { return fill_log_; }

  // AXI line operations that can hold a read tracker, and TIMEOUT_TICK, for the install window under timeouts
  void line_op_open(uint64_t line, uint64_t accept);
  void line_op_close(uint64_t line, uint64_t accept, uint64_t cycle, bool failed);
  void timeout_tick(uint64_t cycle, uint32_t tick) { ticks_.set(cycle, tick); }
  const iny::TickHistory &ticks() const { return ticks_; }
  std::vector<iny::TimeoutDue> timeout_dues() const;
  uint64_t counted_rsp_cycles(uint64_t from, uint64_t to) const { return rsp_clock_.counted(from, to); }
  void check_drained(uint64_t cycle);

  // directed control
  void release_answers(uint64_t at);
  bool release_answer(uint64_t line, uint64_t at);  // the held request of one line
  int held_answers() const { return static_cast<int>(held_.size()); }
  int open_writes() const;                          // write-tracker CQIDs with a request open
  int d2h_req_credits() const { return d2h_req_credits_; }
  int credits_owed_to_block() const { return static_cast<int>(req_return_.size()); }
  void hold_h2d_rsp(uint64_t until) { rsp_hold_until_ = until; }
  void grant_req_credits(int count) { req_grants_ += count; }  // handed back one or two a cycle under the hold
  bool release_follow(uint64_t line, uint64_t at);           // the held second answer of one line
  void release_follows(uint64_t at);
  int held_follows() const { return static_cast<int>(follows_.size()); }
  bool take_held(uint32_t cqid);                       // the held request is answered by the test
  uint32_t send_pull(uint32_t opcode, uint32_t cqid);  // raw pull whose data the host takes
  void close_request(uint32_t cqid);                   // the test has given its last answer
  std::vector<LinkEvent> events;
  bool record = false;

  // faults and raw messages
  void add_fault(const HostFault &fault) { faults.push_back(fault); }
  void clear_faults() { faults.clear(); }
  int faults_caught() const;
  void send_raw_rsp(uint32_t opcode, uint32_t cqid, uint32_t go_state, uint32_t uqid);
  void send_raw_data(uint32_t cqid, const uint8_t *data, bool poison);
  size_t delayed_messages() const { return delayed_.size(); }
  std::vector<HostFault> faults;
  void print_state(FILE *out) const;

  HostKnobs knobs;
  HostStats stats;
  bool snoops_enabled = true;
  uint64_t window_start = 0, window_end = ~0ull;  // bandwidth window
  uint64_t window_h2d = 0, window_d2h = 0;

 private:
  enum Sf : uint8_t { SF_I, SF_S, SF_E };
  enum Event : uint8_t { EV_READ, EV_WRITE, EV_GO, EV_DATA, EV_EXTCMP, EV_GO_I, EV_PULL };

  struct Request {
    bool busy = false;
    uint32_t op = 0;
    uint64_t issued = 0;          // D2H Req accept
    uint64_t line = 0;
    uint64_t gen = 0;
    int remaining = -1;           // H2D messages not yet accepted, -1 before the answer is chosen
    bool read = false;
    bool go_done = false, data_done = false;
    bool answered = false;
    uint32_t go_state = 0;
    uint8_t data[kLineBytes];
    bool poison = false;
    bool pull_error = false;      // weak write: GO_ERR_WritePull after its ExtCmp
    bool taken = false;           // evict: a snoop took the line first
    bool abandoned = false;       // a message was dropped, so the request never completes here
    int fill = -1;                // read: its entry in the fill log
  };
  struct Pull {
    uint32_t cqid;
    uint32_t op;
    uint64_t line;
    bool discard;                 // GO_ERR_WritePull, or a CleanEvict whose line a snoop took
    bool follow_go_i;
    uint64_t gen;
  };
  struct Snoop {
    uint32_t op;
    uint64_t line;
    uint64_t accept = 0;
    bool accepted = false;
    bool clear = false;           // no fill pending from its accept to its answer
    size_t record = 0;            // entry in the snoop log
    bool measured = false;        // traffic snoop, not the end-of-test sweep
    bool rsp = false;
    bool fwd = false;
    bool data = false;
    uint8_t early[kLineBytes];
    uint64_t early_be = 0;
  };
  static constexpr size_t kFillsKept = 4;  // a snoop spans far fewer fills of its line
  struct LineInfo {
    Sf sf = SF_I;
    bool snooped_away = false;
    int cqid = -1;
    uint32_t snoop = 0;
    uint32_t pull = 0;
    uint64_t go_at = 0;           // last GO accepted for a read of the line
    std::vector<int> fills;       // its latest read requests, by fill log entry
  };
  struct Timed {
    uint64_t at;
    uint32_t cqid;
    uint64_t gen;
    Event event;
    bool operator>(const Timed &o) const { return at > o.at; }
  };
  struct WriteTrip {
    uint64_t issued = 0;
    uint64_t h2d_end = 0;         // last H2D message, 0 until then
    uint64_t data_end = 0;        // last pull data
    int pulls = 0;                // pulls still owing data
  };
  struct RspMsg {
    uint32_t opcode, cqid, go_state, uqid;
    uint64_t gen;
    bool extra = false;           // duplicate or raw message, not counted against the request
  };
  struct DataMsg {
    uint32_t cqid;
    uint8_t data[kLineBytes];
    bool poison;
    uint64_t gen;
    bool extra = false;
  };
  struct Delayed {
    uint64_t at;
    bool data;
    RspMsg rsp;
    DataMsg payload;
  };
  struct SnoopMsg {
    uint32_t uqid, op;
    uint64_t line;
    uint64_t barrier;             // H2D Rsp sequence that must be accepted first
    bool held = false;
    uint64_t not_before = 0;      // first cycle it may be shown
  };

  uint64_t latency(bool write);
  uint32_t new_uqid();
  LineInfo &info(uint64_t line) { return lines_[line]; }
  bool fill_pending(uint64_t line, uint64_t from, uint64_t to) const;
  bool timeout_due_now(uint32_t bank, uint64_t from, uint64_t to) const;
  void fill_complete(int index, uint64_t cycle);
  void schedule(uint64_t at, uint32_t cqid, Event event);
  void run_event(const Timed &t, uint64_t cycle);
  bool answer_read(uint32_t cqid, uint64_t cycle);
  bool answer_write(uint32_t cqid, uint64_t cycle);
  void queue_rsp(uint32_t opcode, uint32_t cqid, uint32_t go_state, uint32_t uqid);
  void queue_data(const DataMsg &msg);
  HostFault *match_fault(int message, uint32_t go_state, uint32_t cqid);
  void abandon(uint32_t cqid, uint32_t uqid);
  void retire_on_drop(uint32_t cqid);
  void release_delayed(uint64_t cycle);
  uint32_t register_pull(uint32_t opcode, uint32_t cqid, bool follow_go_i);
  void queue_pull(uint32_t opcode, uint32_t cqid, bool follow_go_i);
  void message_done(uint32_t cqid, uint64_t gen, uint64_t cycle);
  void release(uint32_t cqid);
  void pick_snoop(uint64_t cycle);
  void sweep_step();
  void note_recent(uint64_t line, uint64_t cycle);
  void end_trip(uint64_t gen);
  void follow(uint64_t at, uint32_t cqid, Event event);

  void on_d2h_req(uint32_t opcode, uint32_t cqid, uint64_t line, uint64_t cycle);
  void on_d2h_rsp(uint32_t opcode, uint32_t uqid, uint64_t cycle);
  void on_d2h_data(uint32_t uqid, const uint8_t *data, uint64_t be, bool bogus, bool poison,
                   uint64_t cycle);
  void on_h2d_rsp(const RspMsg &msg, uint64_t cycle);
  void finish_snoop(uint32_t uqid);
  void apply(uint64_t line, const uint8_t *data, uint64_t be);
  void note(uint64_t cycle, Link channel, uint32_t opcode, uint32_t id, uint64_t line,
            bool bogus = false, const uint8_t *data = nullptr, bool poison = false);

  Dut &dut_;
  Scoreboard &scoreboard_;
  Rng rng_;
  uint64_t seed_;

  bool active_ = false;           // link active, credits exchanged
  bool rising_ = false;           // link rose, waiting for the block's credits
  bool credits_given_ = false;   // D2H depth handed to the block since the link rose
  uint64_t lost_at_ = 0;
  bool rsp_showing_ = false;      // a D2H Rsp was valid and not taken last cycle
  uint64_t rsp_first_valid_ = 0;
  int rsp_low_ = 0, data_low_ = 0;
  bool over_req_ = false, over_rsp_ = false, over_data_ = false;
  bool early_ready_seen_ = false, early_credit_seen_ = false;
  std::deque<uint64_t> rsp_owed_, data_owed_;  // H2D transfers whose credit is still due
  uint64_t last_progress_ = 0;
  uint64_t gen_ = 1;
  uint64_t now_ = 0;
  std::vector<Delayed> delayed_;

  std::unordered_map<uint64_t, std::array<uint8_t, kLineBytes>> memory_;
  std::unordered_map<uint64_t, LineInfo> lines_;
  std::vector<Request> requests_;
  std::unordered_map<uint32_t, Pull> pulls_;
  std::unordered_map<uint32_t, Snoop> snoops_;
  uint32_t next_uqid_ = 1;
  std::priority_queue<Timed, std::vector<Timed>, std::greater<Timed>> timed_;
  std::deque<Timed> blocked_;
  std::deque<std::pair<uint32_t, uint64_t>> held_;  // cqid, gen
  uint64_t rsp_hold_until_ = 0;
  int req_grants_ = 0;
  std::deque<Timed> follows_;     // second answers held under hold_follow
  std::deque<uint64_t> sweep_;    // lines still to snoop at the end
  std::vector<std::pair<uint64_t, uint64_t>> recent_;  // line, cycle
  size_t recent_next_ = 0;

  // snoop latency and write round trips
  std::vector<iny::SnoopRecord> snoop_log_;
  std::vector<iny::FillRecord> fill_log_;
  std::vector<uint64_t> fill_latest_;  // latest install of each fill log entry, 0 until complete
  iny::InstallOrder installs_;
  iny::TickHistory ticks_;
  std::map<std::pair<uint64_t, uint64_t>, int> open_ops_;   // line and accept of open line operations
  std::array<std::multiset<uint64_t>, 4> open_accepts_;     // per bank
  std::vector<iny::LineOpRecord> failed_ops_;               // closed with SLVERR late enough to be timeouts
  iny::RspClock rsp_clock_;
  std::unordered_map<uint64_t, WriteTrip> trips_;  // by request generation

  // H2D senders
  std::deque<RspMsg> rsp_q_;
  std::deque<DataMsg> data_q_;
  std::deque<SnoopMsg> req_q_;
  uint64_t rsp_queued_ = 0, rsp_accepted_ = 0;
  int rsp_shown_ = 0;
  bool data_shown_ = false, req_shown_ = false;
  int h2d_req_credits_ = 0, h2d_rsp_credits_ = 0, h2d_data_credits_ = 0;

  // D2H receivers: credits the block holds, and credits owed back to it
  int d2h_req_credits_ = 0, d2h_rsp_credits_ = 0, d2h_data_credits_ = 0;
  std::deque<uint64_t> req_return_, rsp_return_, data_return_;  // due cycles

  StableCheck req_stable_[2], rsp_stable_, data_stable_;
};

#endif
