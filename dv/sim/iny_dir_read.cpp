#include "iny_dir_read.h"

#include <algorithm>
#include <cstring>

#include "iny_dir_common.h"

using namespace directed;
namespace err_class = iny::err_class;

// FREE READ TRACKER AFTER A HOLD
// A read of bank 1 waits for its answer while bank 0 is idle. An illegal H2D Rsp names the bank 1 tracker, and
// read misses to bank 0 reach port 0 in every cycle from 3 before to 6 after it. Every read completes, the message
// is logged against the waiting read, and that read completes once answered.
bool body_read_tracker_after_hold(Bench &b, Rng &) {
  Frame f;
  begin(b, f, "read_tracker_after_hold", kRecordEnd);
  HostModel &h = b.host;
  AxiEngine &port = *b.engines[0];
  const uint64_t held = bank_line(0x53, 1, 3, 0);
  h.knobs.hold_answers = true;
  const size_t from = h.events.size();
  b.engines[3]->push(read_burst(held, 15));
  const LinkEvent *request = nullptr;
  if (!wait_request(b, from, held, &request, 3000, "the bank 1 read")) return false;
  const uint32_t cqid = request->id;
  b.run(8);
  h.knobs.hold_answers = false;

  const uint32_t opcodes[] = {iny::h2d_rsp::WritePull, iny::h2d_rsp::ExtCmp, iny::h2d_rsp::GO_WritePull,
                              iny::h2d_rsp::Fast_GO_WritePull, 7};
  constexpr int kReads = 10;
  constexpr int kBefore = 3;
  int round = 0, earliest = 0, latest = 0;
  for (uint32_t opcode : opcodes) {
    for (int shift = -2; shift <= 2; ++shift, ++round) {
      const size_t ops_from = f.probe.ops.size(), events_from = h.events.size();
      for (int k = 0; k < kReads + 4; ++k) {
        if (k < kReads) {
          const int n = round * kReads + k;
          port.push(read_burst(bank_line(0x54, 0, n % 64, n / 64), static_cast<uint8_t>(k)));
        }
        if (k == kBefore + shift) h.send_raw_rsp(opcode, cqid, iny::go_state::I, 0x300);
        b.step();
      }
      if (!b.run_until([&] { return f.probe.ops.size() - ops_from == kReads && f.probe.answered(ops_from) == kReads; },
                       3000, "the bank 0 reads around the illegal message")) {
        FAIL(b, "round %d (opcode %u, shift %d): %zu of %d bank 0 reads completed", round, opcode, shift,
             f.probe.answered(ops_from), kReads);
        return false;
      }
      const LinkEvent *message = first_event(h, events_from, Link::H2dRsp, held, static_cast<int>(opcode));
      if (!message) {
        FAIL(b, "round %d: the illegal message was not seen on H2D Rsp", round);
        return false;
      }
      f.log.event(err_class::IllegalMessage, message->cycle, cqid, false, held);
      for (size_t i = ops_from; i < f.probe.ops.size(); ++i) {
        const Op &op = f.probe.ops[i];
        const int offset = static_cast<int>(static_cast<int64_t>(op.accept) - static_cast<int64_t>(message->cycle));
        earliest = std::min(earliest, offset);
        latest = std::max(latest, offset);
        if (op.resp != iny::axi_resp::OKAY)
          FAIL(b, "round %d: bank 0 read of line 0x%llx accepted %+d cycles from the illegal message answered SLVERR",
               round, static_cast<unsigned long long>(op.line), offset);
      }
    }
  }
  printf("%s: %d illegal messages for read CQID %u, bank 0 reads accepted from %+d to %+d cycles around them\n",
         g_test, round, cqid, earliest, latest);
  if (earliest > -kBefore || latest < kReads - kBefore - 1)
    FAIL(b, "the bank 0 reads did not cover %d cycles before to %d after the illegal message", kBefore,
         kReads - kBefore - 1);
  b.run(32);
  expect_log(b, g_test, f.log, "after the illegal messages");

  h.release_answer(held, b.cycle());
  if (!b.run_until([&] { return all_idle(b); }, 4000, "the held bank 1 read")) return false;
  const Op *op = f.probe.find(false, held);
  if (!op || op->resp != iny::axi_resp::OKAY)
    FAIL(b, "the bank 1 read named by the illegal messages did not complete with OKAY");
  return wrap_up(b, f);
}
