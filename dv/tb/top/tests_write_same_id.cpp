// Writes of one ID whose host B order outlasts their hold on a frame
#include "mtc_regs.h"
#include "races.h"

// Sixteen frames, all held by NEAR pages 10 to 25, and no migration. Write W1 (ID 0) to line 5 of ZERO page 200
// waits for a frame. Write W2, also ID 0, to line 7 of NEAR page 13 (frame 3) writes its frame and has its near
// B, while its host B stays behind W1's by the per-ID order. RELEASE of page 13 then frees frame 3. W2 holds no
// translation to the frame once its near B is in, so the frame must go to W1 at once. A port that counted W2 as
// holding frame 3 until its host B would keep the frame from W1, and W1 from answering, until WRITE_WAIT_TIMEOUT.
TOP_TEST(write_same_id_release) {
  const char* name = "write_same_id_release";
  Layout& layout = bench.model.layout;
  layout.page_count = 1024;
  layout.frame_count = 16;
  bench.clear_table();
  for (unsigned i = 0; i < 16; i++) bench.preload_near(10 + i, random_page(bench.rng));
  const uint64_t page_first = 200, page_second = 13;
  const unsigned line_first = 5, line_second = 7;
  const uint64_t frame_base = layout.frame_addr(3);
  // Both answers are checked here, next to the cycles that explain them
  bench.model.page(page_first).write_may_fail = true;
  bench.model.page(page_second).write_may_fail = true;

  start_frames_in_use(bench);
  const uint32_t write_wait = bench.apb_read(MTC_WRITE_WAIT_TIMEOUT);
  bench.watchdog_cycles = uint64_t(write_wait) * 2;

  // Near traffic to frame 3: host line writes with their B, and the first job write. The hooks run after the
  // clock edge, so the handshake was in the cycle before.
  const uint64_t addr_first = frame_base + 64 * line_first, addr_second = frame_base + 64 * line_second;
  bool host_aw_first = false, host_aw_second = false;
  uint64_t near_b_first = 0, near_b_second = 0, job_to_frame = 0;
  unsigned near_resp_first = kOkay, near_resp_second = kOkay;
  bench.near.on_aw = [&](uint8_t id, uint64_t addr, unsigned) {
    if (addr < frame_base || addr >= frame_base + 4096) return;
    if ((id >> 6) != 1) {
      if (!job_to_frame) job_to_frame = bench.cycle - 1;
      return;
    }
    host_aw_first |= addr == addr_first;
    host_aw_second |= addr == addr_second;
  };
  // Every zero-fill B comes before W1 is looked up again, so the next B at W1's line after its host AW is its own
  bench.near.on_write_done = [&](uint64_t addr, unsigned resp) {
    if (addr == addr_first && host_aw_first && !near_b_first) {
      near_b_first = bench.cycle - 1;
      near_resp_first = resp;
    }
    if (addr == addr_second && host_aw_second && !near_b_second) {
      near_b_second = bench.cycle - 1;
      near_resp_second = resp;
    }
  };

  auto write_first = line_write(bench.rng, 0, page_first, line_first, 1);
  bench.host.push(write_first);
  bench.run_until([&] { return write_first->beats_sent == 1; }, 2000, "the W beat of W1");
  bench.run(400);
  TB_CHECK(!write_first->done, "W1 answered %u with no free frame", write_first->bresp);

  auto write_second = line_write(bench.rng, 0, page_second, line_second, 1);
  bench.host.push(write_second);
  bench.run_until([&] { return write_second->beats_sent == 1; }, 2000, "the W beat of W2");
  bench.run_until([&] { return near_b_second != 0; }, 2000, "the near B of W2 to frame 3 while W1 waits");
  TB_CHECK(near_resp_second == kOkay, "near B of W2 answered %u", near_resp_second);

  // The driver pairs each B with the oldest write of its ID, so any B now would be out of order
  bench.run(300);
  TB_CHECK(!write_first->done && !write_second->done,
           "a host B of ID 0 came back while W1 still had no frame (answer %u)", write_first->bresp);
  TB_CHECK(bench.apb_read(MTC_FREE_FRAMES) == 0, "FREE_FRAMES %u before the release",
           bench.apb_read(MTC_FREE_FRAMES));
  TB_CHECK(!job_to_frame, "a job wrote frame 3 before the release");

  uint32_t status = bench.command(MTC_OP_RELEASE, page_second);
  TB_CHECK(!(status & MTC_CMD_STATUS_ERROR), "RELEASE of page %llu failed (CMD_STATUS %#x)",
           (unsigned long long)page_second, status);
  bench.model.release(page_second, bench.cycle);
  const uint64_t released = bench.cycle;

  // The zero fill of 64 lines takes a few hundred cycles at this latency, so 4,000 leaves ample room for the
  // delayed free and the replayed lookup, and is still an order below the 65,536-cycle WRITE_WAIT_TIMEOUT that a
  // frame held for W2 until its host B would cost.
  const uint64_t release_bound = 4000;
  bench.run_until([&] { return write_first->done; }, uint64_t(write_wait) + 4000, "the host B of W1");
  bench.run_until([&] { return write_second->done; }, 2000, "the host B of W2");
  auto counters = bench.read_counters();
  auto since = [&](uint64_t cycle) { return cycle ? (long long)(cycle - released) : -1LL; };
  tb_note("%s: W1 AW to B %llu cycles, W2 near B %llu cycles after its AW and %llu before the release; after "
          "the release the first job write to frame 3 at %lld, W1's near B at %lld, W1 answered %s at %llu and W2 "
          "%s at %llu (WRITE_WAIT_TIMEOUT %u), CAPACITY %u",
          name, (unsigned long long)(write_first->done_cycle - write_first->accept_cycle),
          (unsigned long long)(near_b_second - write_second->accept_cycle),
          (unsigned long long)(released - near_b_second),
          since(job_to_frame), since(near_b_first), write_first->bresp == kOkay ? "OKAY" : "SLVERR",
          (unsigned long long)(write_first->done_cycle - released), write_second->bresp == kOkay ? "OKAY" : "SLVERR",
          (unsigned long long)(write_second->done_cycle - released), write_wait, counters[MTC_CNT_CAPACITY]);

  TB_CHECK(write_first->bresp == kOkay, "W1 to ZERO page %llu answered %u although RELEASE freed frame 3",
           (unsigned long long)page_first, write_first->bresp);
  TB_CHECK(write_first->done_cycle - released < release_bound, "W1 took %llu cycles after the release, bound %llu",
           (unsigned long long)(write_first->done_cycle - released), (unsigned long long)release_bound);
  TB_CHECK(job_to_frame, "no job wrote frame 3 after the release, so W1 got no frame from it");
  TB_CHECK(near_b_first && near_resp_first == kOkay, "W1's line reached frame 3 with answer %u at %lld",
           near_resp_first, since(near_b_first));
  // The first B of ID 0 can only be W1's once W1's own line is in the near tier
  TB_CHECK(write_first->done_cycle > near_b_first,
           "the first host B of ID 0 came %llu cycles after the release, before W1's line reached frame 3",
           (unsigned long long)(write_first->done_cycle - released));
  TB_CHECK(write_second->bresp == kOkay, "W2 to page %llu answered %u", (unsigned long long)page_second,
           write_second->bresp);
  TB_CHECK(write_second->done_cycle > write_first->done_cycle, "W2 answered at %llu, not after W1 at %llu",
           (unsigned long long)write_second->done_cycle, (unsigned long long)write_first->done_cycle);
  TB_CHECK(counters[MTC_CNT_CAPACITY] == 0, "CAPACITY %u", counters[MTC_CNT_CAPACITY]);
  TB_CHECK(bench.apb_read(MTC_FREE_FRAMES) == 0, "FREE_FRAMES %u after W1 took the released frame",
           bench.apb_read(MTC_FREE_FRAMES));
  expect_clean_log(bench, name);

  // Page 13 reads as ZERO, as the release came after W2's line reached its frame
  bench.host.push(line_read(0, page_first, 0, 64));
  for (unsigned i = 0; i < 16; i++) bench.host.push(line_read(uint8_t(1 + i), 10 + i, 0, 64));
  bench.drain();
  print_stats(bench, name);
  bench.audit();
}
