// Requests that wait for a frame while others hold what they need
#include "mtc_regs.h"
#include "races.h"

// Sixteen frames, all held by NEAR pages 10 to 25, and no migration. Write A to ZERO page 200 takes its line slot
// and waits for a frame. A 64-line write B to NEAR page 11 follows, and its beats cannot start while A holds a
// slot. A one-line write C to NEAR page 10 comes next, with its beat queued behind those of B. RELEASE of page 10
// then frees frame 0, the only frame A can get. C does not hold its slots, so it holds no translation to frame 0
// either, and the frame must go to A at once. A port that looks C up at its AW keeps frame 0 going round the
// delayed free path until A gives up after WRITE_WAIT_TIMEOUT. With +without_c=1 the run leaves C out, which
// shows that the release alone gives A its frame.
TOP_TEST(held_release_translation) {
  Layout& layout = bench.model.layout;
  layout.page_count = 1024;
  layout.frame_count = 16;
  bench.clear_table();
  for (unsigned i = 0; i < 16; i++) bench.preload_near(10 + i, random_page(bench.rng));
  const uint64_t page_a = 200, page_b = 11, page_c = 10, spare = 12;
  const bool with_c = !bench.args.num("without_c", 0);
  bench.model.page(page_a).write_may_fail = true;
  const uint64_t frame_zero = layout.frame_addr(0);

  start_frames_in_use(bench);
  const uint32_t write_wait = bench.apb_read(MTC_WRITE_WAIT_TIMEOUT);
  bench.watchdog_cycles = uint64_t(write_wait) * 2;

  // First near writes to frame 0 from the host (C) and from a job (A's zero fill)
  uint64_t host_to_frame = 0, job_to_frame = 0;
  bench.near.on_aw = [&](uint8_t id, uint64_t addr, unsigned) {
    if (addr < frame_zero || addr >= frame_zero + 4096) return;
    uint64_t& first = (id >> 6) == 1 ? host_to_frame : job_to_frame;
    if (!first) first = bench.cycle;
  };

  auto write_a = line_write(bench.rng, 1, page_a, 5, 1);
  bench.host.push(write_a);
  bench.run_until([&] { return write_a->beats_sent == 1; }, 2000, "the W beat of write A");
  bench.run(400);
  TB_CHECK(!write_a->done, "write A answered %u with no free frame", write_a->bresp);

  // C writes zeros, so its line reads the same whichever side of the release it lands on
  auto write_b = line_write(bench.rng, 2, page_b, 0, 64);
  auto write_c = line_write(bench.rng, 3, page_c, 0, 1);
  write_c->wdata[0].fill(0);
  bench.host.push(write_b);
  if (with_c) bench.host.push(write_c);
  bench.run_until([&] { return write_b->accepted && (write_c->accepted || !with_c); }, 2000,
                  "the AWs of writes B and C");
  bench.run(300);
  TB_CHECK(write_b->beats_sent == 0 && !write_c->done, "write B sent %u beats, or C answered, while A held its slot",
           write_b->beats_sent);

  uint32_t status = bench.command(MTC_OP_RELEASE, page_c);
  TB_CHECK(!(status & MTC_CMD_STATUS_ERROR), "RELEASE of page %llu failed (CMD_STATUS %#x)",
           (unsigned long long)page_c, status);
  bench.model.release(page_c, bench.cycle);
  const uint64_t released = bench.cycle;

  bench.run_until([&] { return write_a->done; }, uint64_t(write_wait) + 4000, "the answer to write A");
  auto counters = bench.read_counters();
  auto since = [&](uint64_t cycle) { return cycle ? (long long)(cycle - released) : -1LL; };
  tb_note("held_release_translation: write A answered %s %llu cycles after the release (WRITE_WAIT_TIMEOUT %u), "
          "B has %u of 64 beats in and C %s, CAPACITY %u; first write to frame 0 after the release by the host "
          "at %lld and by a job at %lld cycles (-1 for none)",
          write_a->bresp == kOkay ? "OKAY" : "SLVERR", (unsigned long long)(write_a->done_cycle - released),
          write_wait, write_b->beats_sent, !with_c ? "was left out" : write_c->done ? "has answered" : "waits",
          counters[MTC_CNT_CAPACITY], since(host_to_frame), since(job_to_frame));
  TB_CHECK(write_a->bresp == kOkay, "write A to ZERO page %llu answered %u although RELEASE freed frame 0",
           (unsigned long long)page_a, write_a->bresp);
  TB_CHECK(write_a->done_cycle - released < 4000, "write A took %llu cycles after the release",
           (unsigned long long)(write_a->done_cycle - released));
  TB_CHECK(counters[MTC_CNT_CAPACITY] == 0, "CAPACITY %u", counters[MTC_CNT_CAPACITY]);

  // Page 10 is ZERO after the release, so C may still need a frame
  status = bench.command(MTC_OP_RELEASE, spare);
  TB_CHECK(!(status & MTC_CMD_STATUS_ERROR), "RELEASE of page %llu failed (CMD_STATUS %#x)",
           (unsigned long long)spare, status);
  bench.model.release(spare, bench.cycle);
  bench.drain(uint64_t(write_wait) * 2);
  TB_CHECK(write_b->bresp == kOkay && (!with_c || write_c->bresp == kOkay), "writes B and C answered %u and %u",
           write_b->bresp, write_c->bresp);
  expect_clean_log(bench, "held_release_translation");

  bench.host.push(line_read(4, page_a, 0, 64));
  bench.host.push(line_read(5, page_b, 0, 64));
  bench.drain();
  print_stats(bench, "held_release_translation");
  bench.audit();
}
