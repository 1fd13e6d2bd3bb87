// A write to a FAR page with every frame in use, under a stream of FAR reads
#include "mtc_regs.h"
#include "races.h"

// Sixteen frames, all held by NEAR pages, and 48 FAR pages that the host keeps reading with 24 one-line
// reads outstanding. Demotions free frames while free frames are below 2, and each freed frame can go to a
// read promotion or to the write that waits for it. The write must get one and answer OKAY, because the
// memory is healthy and pages can always be demoted.
TOP_TEST(full_near_write_far) {
  Layout& layout = bench.model.layout;
  layout.page_count = 1024;
  layout.frame_count = 16;
  bench.clear_table();
  auto contents = far_contents(16 + 49);
  for (unsigned i = 0; i < 16; i++) bench.preload_near(i, contents[i]);
  std::vector<uint64_t> far_pages;
  for (unsigned i = 0; i < 48; i++) {
    bench.preload_far(16 + i, contents[16 + i]);
    far_pages.push_back(16 + i);
  }
  const uint64_t write_page = 64;
  bench.preload_far(write_page, contents[64]);
  // The response is checked below, with the cycles and counters that explain it
  bench.model.page(write_page).write_may_fail = true;

  fixed_latency(bench.near, 30);
  fixed_latency(bench.far, 30);
  bench.start(false);
  TB_CHECK(bench.apb_read(MTC_FREE_FRAMES) == 0, "FREE_FRAMES %u with every frame preloaded",
           bench.apb_read(MTC_FREE_FRAMES));
  bench.apb_write(MTC_LOW_WATERMARK, 2);
  bench.apb_write(MTC_HIGH_WATERMARK, 0x3FFFFFF);
  bench.apb_write(MTC_SWEEP_INTERVAL, 1);
  bench.apb_write(MTC_BW_BYTES, 0x100000);
  bench.apb_write(MTC_BW_BURST, 0x100000);
  const uint32_t write_wait = bench.apb_read(MTC_WRITE_WAIT_TIMEOUT);
  bench.enable(true, true);
  full_speed_host(bench);

  // Far writes belong to demotions only, so they show when frames were being freed
  std::vector<uint64_t> stream_writes;
  bench.far.on_aw = [&](uint8_t, uint64_t, unsigned) { stream_writes.push_back(bench.cycle); };

  std::vector<HostTxnPtr> reads;
  const unsigned outstanding = unsigned(bench.args.num("reads", 24));
  unsigned open = 0;
  auto keep_reading = [&] {
    while (open < outstanding) {
      auto txn = line_read(uint8_t(bench.rng.below(64)), far_pages[bench.rng.below(48)], bench.rng.below(64), 1);
      txn->on_done = [&open](HostTxn&) { open--; };
      bench.host.push(txn);
      reads.push_back(txn);
      open++;
    }
  };

  for (unsigned i = 0; i < 4000; i++) {
    keep_reading();
    bench.step();
  }
  uint32_t promotions_before = read_counter(bench, MTC_CNT_PROMOTION);
  uint32_t demotions_before = read_counter(bench, MTC_CNT_DEMOTION);
  auto write = line_write(bench.rng, 100, write_page, bench.rng.below(64), 1);
  bench.host.push(write);
  bench.run_until(
      [&] {
        keep_reading();
        return write->done;
      },
      uint64_t(write_wait) * 2, "the answer to the write to a FAR page");
  bench.drain(200000);

  uint64_t waited = write->done_cycle - write->accept_cycle;
  std::string text;
  for (uint64_t cycle : stream_writes)
    text += " " + std::to_string((long long)cycle - (long long)write->accept_cycle);
  tb_note("full_near_write_far: far write bursts at these cycles from the write's acceptance:%s",
          text.empty() ? " none" : text.c_str());
  auto counters = bench.read_counters();
  tb_note("full_near_write_far: write answered %s %llu cycles after it was accepted (WRITE_WAIT_TIMEOUT %u); "
          "since then PROMOTION %u DEMOTION %u; in all SERVE %u CAPACITY %u, %zu reads",
          write->bresp == kOkay ? "OKAY" : "SLVERR", (unsigned long long)waited, write_wait,
          counters[MTC_CNT_PROMOTION] - promotions_before, counters[MTC_CNT_DEMOTION] - demotions_before,
          counters[MTC_CNT_SERVE], counters[MTC_CNT_CAPACITY], reads.size());
  TB_CHECK(write->bresp == kOkay, "the write to FAR page %#llx answered %u with a healthy memory",
           (unsigned long long)write_page, write->bresp);
  TB_CHECK(counters[MTC_CNT_CAPACITY] == 0, "CAPACITY %u", counters[MTC_CNT_CAPACITY]);
  TB_CHECK(counters[MTC_CNT_DEMOTION] > 0, "no demotion freed a frame");
  for (auto& entry : bench.pop_log())
    tb_fail("log entry with code %u source %u for page %#llx", entry.code, entry.source,
            (unsigned long long)entry.page);

  bench.enable(true, false);
  quiesce(bench);
  print_stats(bench, "full_near_write_far");
  bench.audit();
}
