#include "iny_line_model.h"

#include "iny_scoreboard.h"

namespace iny {

namespace {

using namespace d2h_req;

bool fail(std::string *why, const std::string &text) {
  if (why) *why = text;
  return false;
}

void install(LineState &state, const LineContext &context, HostEffect *effect) {
  uint8_t may = kHoldI;
  if (state.go_state == go_state::S || state.go_state == go_state::E ||
      state.go_state == go_state::M) {
    if (state.opcode == RdOwn || state.opcode == RdOwnNoData) {
      may = kHoldM;
    } else {
      may = 0;
      if (state.alloc_on) {
        may |= state.go_state == go_state::S ? kHoldS
               : state.go_state == go_state::E ? kHoldE
                                               : kHoldM;
      }
      if (state.alloc_off) may |= kHoldI;
    }
  }
  state.may = may;
  state.poison = (may != kHoldI && state.data && state.data_poison) ? Tri::Yes : Tri::No;
  state.grant = context.cycle;
  state.busy = false;
  state.late_dirty = false;
  state.late_clean = false;
  if (effect) {
    effect->retired = true;
    effect->installed = true;
    effect->go_err = state.go_state == go_state::Err;
  }
}

void finish_evict_pull(LineState &state, HostEffect *effect) {
  state.busy = false;
  state.evict_pulled = true;
  if (effect) {
    effect->retired = true;
    effect->pull = true;
  }
}

}  // namespace

Tri merge(Tri a, Tri b) { return a == b ? a : Tri::Either; }

const char *hold_name(uint8_t may) {
  static const char *names[16] = {"none", "I",   "S",   "I/S",   "E",   "I/E",   "S/E",   "I/S/E",
                                  "M",    "I/M", "S/M", "I/S/M", "E/M", "I/E/M", "S/E/M", "any"};
  return names[may & 15];
}

const char *d2h_req_name(uint32_t opcode) {
  static const char *names[] = {"RdShared", "RdAny",  "RdOwn",   "RdOwnNoData", "DirtyEvict",
                                "CleanEvict", "CleanEvictNoData", "WrInv", "ItoMWr", "WOWrInv",
                                "WOWrInvF", "CLFlush", "CacheFlushed"};
  return opcode < 13 ? names[opcode] : "unknown";
}

const char *d2h_rsp_name(uint32_t opcode) {
  static const char *names[] = {"RspIHitI", "RspVHitV", "RspIHitSE",
                                "RspSHitSE", "RspSFwdM", "RspIFwdM"};
  return opcode < 6 ? names[opcode] : "unknown";
}

const char *h2d_req_name(uint32_t opcode) {
  static const char *names[] = {"SnpData", "SnpInv", "SnpCur"};
  return opcode < 3 ? names[opcode] : "unknown";
}

const char *h2d_rsp_name(uint32_t opcode) {
  static const char *names[] = {"GO",
                                "WritePull",
                                "GO_WritePull",
                                "GO_WritePull_Drop",
                                "GO_ERR_WritePull",
                                "Fast_GO_WritePull",
                                "ExtCmp"};
  return opcode < 7 ? names[opcode] : "unknown";
}

const char *go_name(uint32_t state) {
  static const char *names[] = {"GO-I", "GO-S", "GO-E", "GO-M", "GO-Err"};
  return state < 5 ? names[state] : "GO-?";
}

bool is_read_request(uint32_t opcode) { return opcode <= RdOwnNoData; }

bool is_evict(uint32_t opcode) {
  return opcode == DirtyEvict || opcode == CleanEvict || opcode == CleanEvictNoData;
}

LineState merge(const LineState &a, const LineState &b) {
  LineState out = a;
  out.may = a.may | b.may;
  out.poison = merge(a.poison, b.poison);
  out.data_left = merge(a.data_left, b.data_left);
  out.evict_poison = merge(a.evict_poison, b.evict_poison);
  out.late_dirty = a.late_dirty || b.late_dirty;
  out.late_clean = a.late_clean || b.late_clean;
  return out;
}

bool LineContext::drop_ok(const LineState &state) const {
  return settings->any(state.grant, cycle, [](const Settings &s) { return s.policy() == 0; });
}

bool LineContext::clean_message_ok(const LineState &state) const {
  return settings->any(state.grant, cycle, [](const Settings &s) { return s.policy() != 0; });
}

bool LineContext::policy_ok(const LineState &state, int policy) const {
  return settings->any(state.grant, cycle,
                       [policy](const Settings &s) { return s.policy() == policy; });
}

// HOST MESSAGES

bool host_rsp_accepted(const LineState &state, uint32_t opcode, uint32_t go) {
  using namespace h2d_rsp;
  if (!state.busy) return false;
  const uint32_t request = state.opcode;

  // a Drop to any other request is illegal and leaves the tracker as it was
  if (opcode == GO_WritePull_Drop) return request == CleanEvict;

  if (is_read_request(request)) {
    if (opcode != GO || state.go) return false;
    switch (request) {
      case RdAny:
        return go <= go_state::Err;
      case RdShared:
        return go == go_state::S || go == go_state::I || go == go_state::Err;
      default:
        return go == go_state::M || go == go_state::E || go == go_state::Err;
    }
  }

  switch (request) {
    case DirtyEvict:
    case ItoMWr:
      return opcode == GO_WritePull || opcode == GO_ERR_WritePull;
    case CleanEvict:
      return opcode == GO_WritePull;
    case CleanEvictNoData:
    case CLFlush:
    case CacheFlushed:
      return opcode == GO && go == go_state::I;
    case WrInv:
      if (!state.write_pull) {
        return opcode == WritePull || opcode == GO_WritePull || opcode == GO_ERR_WritePull;
      }
      return opcode == GO && (go == go_state::I || go == go_state::Err);
    case WOWrInv:
    case WOWrInvF:
      if (opcode == ExtCmp) return !state.ext_cmp;
      if (opcode == Fast_GO_WritePull || opcode == GO_ERR_WritePull) return !state.fast_go;
      return false;
    default:
      return false;
  }
}

bool host_data_accepted(const LineState &state) {
  return state.busy && is_read_request(state.opcode) && state.opcode != RdOwnNoData &&
         !state.data;
}

// EVENTS

bool apply(LineState &state, const LineEvent &event, const LineContext &context,
           std::string *why, HostEffect *effect) {
  bool legal = true;
  const uint8_t clean = kHoldS | kHoldE;

  switch (event.kind) {
    case LineEvent::kRequest: {
      const uint32_t op = event.opcode;

      // an earlier evict whose tracker retired has committed its data
      if (state.evict && state.evict_pulled) state.evict = false;
      const bool dropped = (state.may & clean) && context.drop_ok(state);
      if (state.busy) {
        legal = fail(why, std::string(d2h_req_name(op)) + " while " + d2h_req_name(state.opcode) +
                              " is outstanding on the line");
      } else if (is_read_request(op) || op == WrInv || op == ItoMWr || op == WOWrInv ||
                 op == WOWrInvF || op == CLFlush) {
        const bool upgrade = (op == RdOwn || op == RdOwnNoData) && (state.may & kHoldS);
        if (!(state.may & kHoldI) && !dropped && !upgrade) {
          legal = fail(why, std::string(d2h_req_name(op)) + " for a line held " +
                                hold_name(state.may) + " that never left");
        }
      } else if (op == DirtyEvict) {
        if (!(state.may & kHoldM) && !state.late_dirty) {
          legal = fail(why, std::string("DirtyEvict for a line held ") + hold_name(state.may));
        }
      } else if (op == CleanEvict || op == CleanEvictNoData) {
        if (!(state.may & clean) && !state.late_clean) {
          legal = fail(why, std::string(d2h_req_name(op)) + " for a line held " +
                                hold_name(state.may));
        } else if (!state.late_clean &&
                   !context.policy_ok(state, op == CleanEvict ? clean_policy::Evict
                                                              : clean_policy::EvictNoData)) {
          legal = fail(why, std::string(d2h_req_name(op)) + " does not follow CTRL.CLEAN_VICTIM");
        }
      }

      if (is_evict(op)) {
        state.evict = true;
        state.evict_opcode = op;
        state.evict_cqid = event.cqid;
        state.evict_pulled = false;
        state.evict_poison = state.poison;
        if (op != DirtyEvict) {
          state.data_left = Tri::No;
        } else if (state.may & kHoldM) {
          state.data_left = state.late_dirty ? Tri::Either : Tri::No;
        } else {
          state.data_left = Tri::Yes;
        }
      }
      state.busy = true;
      state.opcode = op;
      state.cqid = event.cqid;
      state.issued = event.cycle;
      state.alloc_on = event.alloc_on;
      state.alloc_off = event.alloc_off;
      state.go = state.data = state.data_poison = false;
      state.write_pull = state.fast_go = state.ext_cmp = false;
      state.may = kHoldI;
      state.poison = Tri::No;
      state.late_dirty = state.late_clean = false;
      break;
    }

    case LineEvent::kHostRsp: {
      using namespace h2d_rsp;
      if (!host_rsp_accepted(state, event.opcode, event.value)) {
        return fail(why, std::string(h2d_rsp_name(event.opcode)) + " not expected by " +
                             d2h_req_name(state.opcode));
      }
      if (effect) effect->accepted = true;
      const uint32_t request = state.opcode;

      if (event.opcode == GO_WritePull_Drop) {
        state.evict = false;
        state.busy = false;
        if (effect) effect->retired = true;
        break;
      }

      if (is_read_request(request)) {
        state.go = true;
        state.go_state = event.value;
        if (state.data || request == RdOwnNoData) install(state, context, effect);
        break;
      }

      switch (request) {
        case DirtyEvict:
        case CleanEvict:
          finish_evict_pull(state, effect);
          if (effect) effect->pull_err = event.opcode == GO_ERR_WritePull;
          break;
        case CleanEvictNoData:
          state.evict = false;
          state.busy = false;
          if (effect) effect->retired = true;
          break;
        case ItoMWr:
        case CLFlush:
        case CacheFlushed:
          state.busy = false;
          if (effect) {
            effect->retired = true;
            effect->pull = request == ItoMWr;
            effect->pull_err = event.opcode == GO_ERR_WritePull;
          }
          break;
        case WrInv:
          if (event.opcode == WritePull) {
            state.write_pull = true;
            if (effect) effect->pull = true;
          } else {
            state.busy = false;
            if (effect) {
              effect->retired = true;
              effect->pull = event.opcode != GO;
              effect->pull_err = event.opcode == GO_ERR_WritePull ||
                                 (event.opcode == GO && event.value == go_state::Err);
            }
          }
          break;
        case WOWrInv:
        case WOWrInvF:
          if (event.opcode == ExtCmp) {
            state.ext_cmp = true;
          } else {
            state.fast_go = true;
            if (effect) {
              effect->pull = true;
              effect->pull_err = event.opcode == GO_ERR_WritePull;
            }
          }
          if ((state.fast_go && state.ext_cmp) || event.opcode == GO_ERR_WritePull) {
            state.busy = false;
            if (effect) effect->retired = true;
          }
          break;
        default:
          break;
      }
      break;
    }

    case LineEvent::kHostData:
      if (!host_data_accepted(state)) return fail(why, "H2D Data not expected");
      if (effect) effect->accepted = true;
      state.data = true;
      state.data_poison = event.flag;
      if (state.go) install(state, context, effect);
      break;

    case LineEvent::kPullData: {
      if (!state.evict || !state.evict_pulled) {
        legal = fail(why, "evict pull data with no evict waiting for it");
        break;
      }
      const bool bogus = event.flag;
      if (state.data_left == Tri::Yes && !bogus) {
        legal = fail(why, "Bogus 0 after the line's data left on a snoop");
      } else if (state.data_left == Tri::No && bogus) {
        legal = fail(why, "Bogus 1 although no data left after the evict issued");
      } else if (state.evict_poison == Tri::Yes && !event.flag2) {
        legal = fail(why, "poisoned line left without poison");
      } else if (state.evict_poison == Tri::No && event.flag2) {
        legal = fail(why, "poison set on a clean line");
      }
      state.evict = false;
      break;
    }

    case LineEvent::kOwnReady: {
      if (state.may & kHoldE) state.may |= kHoldM;

      // a full-line write clears the poison (interface, GO on a read)
      if (event.flag2 && (state.may & (kHoldE | kHoldM)) && state.poison != Tri::No) {
        state.poison = Tri::Either;
      }

      // An ownership write drops an S copy without a message, whatever the clean
      // victim policy (interface, D2H requests per line operation).
      const bool allocating = context.settings->any(
          context.cycle, context.cycle, [](const Settings &s) { return s.alloc_enable; });
      if ((state.may & kHoldS) && allocating) state.may |= kHoldI;
      break;
    }

    case LineEvent::kOwnWrite: {
      const bool quiet = event.flag;
      const bool full = event.flag2;
      if (quiet) {
        if (!(state.may & (kHoldE | kHoldM))) {
          legal = fail(why, std::string("ownership write completed OKAY on a line held ") +
                                hold_name(state.may) + " with no link traffic");
        }
        state.may = kHoldM;
        if (full) state.poison = Tri::No;
      } else if (state.may & kHoldE) {
        state.may |= kHoldM;
        if (full && state.poison != Tri::No) state.poison = Tri::Either;
      }
      break;
    }

    case LineEvent::kFlushed:
      if (state.busy) {
        legal = fail(why, std::string("CacheFlushed while ") + d2h_req_name(state.opcode) +
                              " is outstanding on the line");
      } else if (state.may == kHoldM) {
        legal = fail(why, "CacheFlushed while the line is held M");
      }
      state.may = kHoldI;
      state.poison = Tri::No;
      state.late_dirty = state.late_clean = false;
      break;
  }
  return legal;
}

// SNOOPS

void snoop_outcomes(const LineState &state, uint32_t snoop, const LineContext &context,
                    std::vector<SnoopOutcome> &out) {
  using namespace d2h_rsp;
  out.clear();
  auto add = [&](uint32_t answer, const LineState &after) {
    for (auto &item : out) {
      if (item.answer == answer) {
        item.after = merge(item.after, after);
        return;
      }
    }
    out.push_back({answer, after});
  };

  // write and evict trackers
  if (state.busy && !is_read_request(state.opcode)) {
    LineState after = state;
    if (state.opcode == DirtyEvict) {
      // data that already left for an earlier snoop is not forwarded again (interface, Snoops)
      if (state.data_left != Tri::No) add(RspIHitI, state);
      if (state.data_left != Tri::Yes) {
        after.data_left = Tri::Yes;
        add(RspIFwdM, after);
      }
    } else if (state.opcode == CleanEvict || state.opcode == CleanEvictNoData) {
      add(RspIHitSE, after);
    } else {
      add(RspIHitI, after);
    }
    return;
  }
  if (!state.busy && state.evict && state.evict_pulled) {
    LineState after = state;
    add(RspIHitI, after);
    if (state.evict_opcode == DirtyEvict) {
      after.data_left = Tri::Yes;
      add(RspIFwdM, after);
    } else {
      add(RspIHitSE, after);
    }
    return;
  }

  // read trackers: with the GO in, the snoop waits for the install
  if (state.busy) {
    if (!state.go) add(RspIHitI, state);
    return;
  }

  // cache state
  auto left = [&](uint8_t may) {
    LineState after = state;
    after.may = may;
    if (may == kHoldI) after.poison = Tri::No;
    return after;
  };
  // an evict issued before an earlier snoop answer is still a tracker
  if (state.late_dirty) add(RspIFwdM, state);
  if (state.late_clean) add(RspIHitSE, state);

  if (state.may & kHoldI) add(RspIHitI, left(kHoldI));
  if (state.may & kHoldM) {
    LineState gone = left(kHoldI);
    gone.late_dirty = true;
    add(RspIFwdM, gone);
    if (snoop == h2d_req::SnpData) add(RspSFwdM, left(kHoldS));
  }
  for (uint8_t clean : {kHoldE, kHoldS}) {
    if (!(state.may & clean)) continue;
    if (snoop == h2d_req::SnpInv) add(RspIHitSE, left(kHoldI));
    if (snoop == h2d_req::SnpData) add(RspSHitSE, left(kHoldS));
    if (snoop == h2d_req::SnpCur) add(RspVHitV, left(clean));
    if (context.clean_message_ok(state)) {
      LineState gone = left(kHoldI);
      gone.late_clean = true;
      add(RspIHitSE, gone);
    }
    if (context.drop_ok(state)) add(RspIHitI, left(kHoldI));
  }
}

}  // namespace iny
