#ifndef INY_LINE_MODEL_H
#define INY_LINE_MODEL_H

#include <cstdint>
#include <string>
#include <vector>

#include "iny_ref_model.h"

namespace iny {

// States the block may hold a line in, as a set
enum : uint8_t { kHoldI = 1, kHoldS = 2, kHoldE = 4, kHoldM = 8 };

enum class Tri : uint8_t { No, Yes, Either };

Tri merge(Tri a, Tri b);
const char *hold_name(uint8_t may);
const char *d2h_req_name(uint32_t opcode);
const char *d2h_rsp_name(uint32_t opcode);
const char *h2d_req_name(uint32_t opcode);
const char *h2d_rsp_name(uint32_t opcode);
const char *go_name(uint32_t state);

bool is_read_request(uint32_t opcode);
bool is_evict(uint32_t opcode);

// The block's side of one line as the link shows it. Only one request per
// line can be outstanding, so its tracker state lives here too.
struct LineState {
  uint8_t may = kHoldI;
  Tri poison = Tri::No;
  uint64_t grant = 0;  // cycle of the last install

  // outstanding request, from its D2H Req until its last H2D message
  bool busy = false;
  uint32_t opcode = 0;
  uint32_t cqid = 0;
  uint64_t issued = 0;
  bool alloc_on = true;    // the request may have been decided with ALLOC_EN 1
  bool alloc_off = false;  // or with 0
  bool go = false;
  uint32_t go_state = 0;
  bool data = false;
  bool data_poison = false;
  bool write_pull = false;  // WrInv WritePull
  bool fast_go = false;
  bool ext_cmp = false;

  // evict data not yet on D2H Data; its tracker may not have committed it
  bool evict = false;
  uint32_t evict_opcode = 0;
  uint32_t evict_cqid = 0;
  bool evict_pulled = false;
  Tri data_left = Tri::No;
  Tri evict_poison = Tri::No;

  // an evict issued before a snoop decision can still transfer after it
  bool late_dirty = false;
  bool late_clean = false;
};

LineState merge(const LineState &a, const LineState &b);

struct LineContext {
  const SettingsHistory *settings = nullptr;
  uint64_t cycle = 0;
  bool drop_ok(const LineState &state) const;
  bool clean_message_ok(const LineState &state) const;
  bool policy_ok(const LineState &state, int policy) const;
};

// One event on a line, kept while a snoop on the line is unanswered so that
// the answer can be placed at any point of its window.
struct LineEvent {
  enum Kind : uint8_t {
    kRequest,    // D2H Req transferred: opcode, cqid
    kHostRsp,    // H2D Rsp accepted: opcode, value = GO state
    kHostData,   // H2D Data accepted: flag = poison
    kPullData,   // D2H Data of a pull on this line: flag = bogus, flag2 = poison
    kOwnReady,   // ownership write has all its data and may hit from now on: flag2 = full
    kOwnWrite,   // ownership write completed OKAY: flag = no link activity, flag2 = full
    kFlushed,    // CacheFlushed transferred
  };
  Kind kind;
  uint32_t opcode = 0;
  uint32_t value = 0;
  uint32_t cqid = 0;
  bool flag = false;
  bool flag2 = false;
  bool alloc_on = true;
  bool alloc_off = false;
  uint64_t cycle = 0;
};

// What an accepted H2D Rsp did to the tracker
struct HostEffect {
  bool accepted = false;
  bool retired = false;    // last expected H2D message
  bool pull = false;       // data must follow on D2H Data
  bool installed = false;  // read tracker installed
  bool go_err = false;
  bool pull_err = false;   // GO_ERR_WritePull
};

// Applies one event. Returns false, with the reason, when the event is not
// legal in the state; the state is then updated as if it were.
bool apply(LineState &state, const LineEvent &event, const LineContext &context,
           std::string *why, HostEffect *effect = nullptr);

// Whether the tracker accepts the message, without changing anything.
bool host_rsp_accepted(const LineState &state, uint32_t opcode, uint32_t go_state);
bool host_data_accepted(const LineState &state);

struct SnoopOutcome {
  uint32_t answer;
  LineState after;
};

// Every answer the state allows to a snoop, with the state it leaves.
void snoop_outcomes(const LineState &state, uint32_t snoop, const LineContext &context,
                    std::vector<SnoopOutcome> &out);

}  // namespace iny

#endif
