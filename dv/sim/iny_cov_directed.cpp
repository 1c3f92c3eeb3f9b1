#include "iny_cov_directed.h"

#include <algorithm>
#include <vector>

#include "iny_dcoh_regs.h"
#include "iny_traffic.h"

namespace {

constexpr int kSnoopTrackers = 64;  // snoop trackers of the specification's resource table

const LinkEvent *find_request(const HostModel &h, size_t from, uint64_t line) {
  for (size_t i = from; i < h.events.size(); ++i)
    if (h.events[i].channel == Link::D2hReq && h.events[i].line == line) return &h.events[i];
  return nullptr;
}

bool csr_write(Bench &b, uint32_t addr, uint32_t data) {
  b.apb.write(addr, data);
  return b.run_until([&] { return b.apb.idle(); }, 100, "an APB write");
}

bool clear_log(Bench &b, int error_class) {
  return csr_write(b, INY_REG_ERR_COUNT(error_class), 0) && csr_write(b, INY_REG_IRQ_STATUS, INY_IRQ_MASK) &&
         csr_write(b, INY_REG_ERR_FIRST_CLASS, INY_ERR_FIRST_VALID_MASK);
}

uint32_t error_count(Bench &b, int error_class) {
  bool ok = true;
  const uint32_t count = b.read_csr(INY_REG_ERR_COUNT(error_class), &ok);
  if (!ok) errors().fail(b.cycle(), "directed", "APB read of ERR_COUNT%d failed", error_class);
  return count;
}

}  // namespace

// SNOOP TRACKERS FULL
// Snoops of lines whose GO has arrived and whose data is held wait in their trackers, so 80 of them fill all
// 64 snoop trackers and the rest wait for H2D Req credits. Every snoop answer and read return is checked by
// the scoreboard once the data is released.
bool body_snoop_trackers_full(Bench &b, Rng &) {
  HostModel &h = b.host;
  constexpr int kLines = 80;
  constexpr int kDataHold = 3000;

  h.knobs.lat_ns = 100.0;
  h.knobs.go_m = 0.0;
  h.knobs.go_delay = 0;
  h.knobs.data_delay = kDataHold;
  for (auto &engine : b.engines) engine->knobs.max_reads = 64;

  std::vector<uint64_t> lines;
  for (int i = 0; i < kLines; ++i) {
    const uint64_t line = bank_line(3, i % 4, (i / 4) % 32, i / 128);
    lines.push_back(line);
    b.engines[i % 4]->push(read_burst(line, static_cast<uint8_t>((i / 4) % 16)));
  }
  const uint64_t reads = h.stats.reads;
  if (!b.run_until([&] { return h.stats.reads >= reads + kLines; }, 5000, "the reads")) return false;
  b.run(400);  // every GO accepted, every data still held

  const uint64_t snoops = h.stats.snoops;
  for (uint64_t line : lines) h.snoop(line, iny::h2d_req::SnpInv);
  if (h.stats.snoops != snoops + kLines)
    errors().fail(b.cycle(), "directed", "only %llu of %d snoops queued",
                  static_cast<unsigned long long>(h.stats.snoops - snoops), kLines);
  if (!b.run_until([&] { return all_idle(b); }, 20000, "the held data and snoops")) return false;

  // most snoops open at once, from the accepted H2D Req and the sent D2H Rsp
  int open = 0, most = 0;
  for (const LinkEvent &e : h.events) {
    if (e.channel == Link::H2dReq) most = std::max(most, ++open);
    if (e.channel == Link::D2hRsp) --open;
  }
  printf("snoop trackers full: %d snoops behind GOs with data held %d cycles, at most %d open\n", kLines,
         kDataHold, most);
  if (most < kSnoopTrackers)
    errors().fail(b.cycle(), "directed", "at most %d snoops were open, never all %d trackers", most,
                  kSnoopTrackers);
  return !b.fatal();
}

// ILLEGAL DROP
// The host answers a full-line strong write (ItoMWr) with GO_WritePull_Drop ahead of its GO_WritePull. The drop
// must be logged once as ILLEGAL_DROP and change nothing: no B and no data until the GO_WritePull, which then
// completes the write with OKAY. A read of the line afterwards is checked by the scoreboard.
bool body_illegal_drop(Bench &b, Rng &rng) {
  HostModel &h = b.host;
  AxiEngine &port = *b.engines[1];
  const uint64_t line = bank_line(13, 2, 9, 0);

  int answers = 0, slverr = 0;
  port.on_b = [&](const AxiB &r) {
    ++answers;
    slverr += r.resp == iny::axi_resp::SLVERR;
  };

  const size_t from = h.events.size();
  h.knobs.hold_answers = true;
  port.push(line_burst(rng, true, line, 1, 3, iny::write_class::Strong));
  const LinkEvent *request = nullptr;
  if (!b.run_until([&] { return (request = find_request(h, from, line)) != nullptr; }, 2000, "the ItoMWr"))
    return false;
  if (request->opcode != iny::d2h_req::ItoMWr)
    errors().fail(b.cycle(), "directed", "full strong write sent opcode %u, not ItoMWr", request->opcode);
  const uint32_t cqid = request->id;
  b.run(16);
  h.send_raw_rsp(iny::h2d_rsp::GO_WritePull_Drop, cqid, iny::go_state::I, 0);
  b.run(300);
  if (answers != 0) errors().fail(b.cycle(), "directed", "write answered after an illegal drop, before GO_WritePull");

  const uint32_t count = error_count(b, INY_ERR_ILLEGAL_DROP);
  if (count != 1)
    errors().fail(b.cycle(), "directed", "ERR_COUNT%d is %u after one illegal drop", INY_ERR_ILLEGAL_DROP, count);
  h.knobs.hold_answers = false;
  h.release_answers(b.cycle());
  if (!b.run_until([&] { return answers >= 1; }, 2000, "the B response")) return false;
  if (slverr != 0) errors().fail(b.cycle(), "directed", "write completed by its GO_WritePull got SLVERR");
  printf("illegal drop: CQID %u answered GO_WritePull_Drop, then GO_WritePull, B OKAY, ERR_COUNT%d %u\n", cqid,
         INY_ERR_ILLEGAL_DROP, count);

  // clear the log for the end-of-run register check
  port.on_b = nullptr;
  if (!clear_log(b, INY_ERR_ILLEGAL_DROP)) return false;

  port.push(read_burst(line, 4));
  if (!b.run_until([&] { return all_idle(b); }, 20000, "the read after the drop")) return false;
  return !b.fatal();
}

// OPCODE OUTSIDE THE ENCODING
// H2D Rsp opcode 7 names a busy write tracker while its answer is held. The message must be dropped and logged
// once as ILLEGAL_MESSAGE, and the write must then complete normally on the held answer.
bool body_illegal_opcode(Bench &b, Rng &rng) {
  constexpr uint32_t kUnusedOpcode = 7;
  HostModel &h = b.host;
  AxiEngine &port = *b.engines[2];
  const uint64_t line = bank_line(13, 1, 11, 0);

  h.knobs.hold_answers = true;
  const size_t from = h.events.size();
  port.push(line_burst(rng, true, line, 1, 5, iny::write_class::Strong));
  const LinkEvent *request = nullptr;
  if (!b.run_until([&] { return (request = find_request(h, from, line)) != nullptr; }, 2000, "the write request"))
    return false;
  const uint32_t cqid = request->id;
  b.run(20);
  h.send_raw_rsp(kUnusedOpcode, cqid, iny::go_state::I, 0);
  b.run(40);

  const uint32_t count = error_count(b, INY_ERR_ILLEGAL_MESSAGE);
  if (count != 1)
    errors().fail(b.cycle(), "directed", "ERR_COUNT%d is %u after one H2D Rsp with opcode %u",
                  INY_ERR_ILLEGAL_MESSAGE, count, kUnusedOpcode);
  printf("illegal opcode: opcode %u to write CQID %u, ERR_COUNT%d %u\n", kUnusedOpcode, cqid,
         INY_ERR_ILLEGAL_MESSAGE, count);
  if (!clear_log(b, INY_ERR_ILLEGAL_MESSAGE)) return false;

  h.knobs.hold_answers = false;
  h.release_answers(b.cycle());
  port.push(read_burst(line, 6));
  if (!b.run_until([&] { return all_idle(b); }, 20000, "the held write and the read")) return false;
  return !b.fatal();
}
