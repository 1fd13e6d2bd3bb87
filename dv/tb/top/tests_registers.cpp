#include "mtc_regs.h"
#include "races.h"

// PAGE_COUNT lowered and raised on a disabled block, with requests on both sides of the limit in the first cycles
// after ENABLE is set again
TOP_TEST(page_count_change) {
  Layout& l = bench.model.layout;
  l.page_count = 256;
  l.frame_count = 32;
  bench.clear_table();
  preload_near_range(bench, 0, 4);
  preload_near_range(bench, 120, 4);
  bench.start();
  full_speed_host(bench);

  for (uint64_t limit : {uint64_t(122), uint64_t(256), uint64_t(121), uint64_t(256)}) {
    bench.enable(false);
    bench.apb_write(MTC_PAGE_COUNT, uint32_t(limit));
    l.page_count = limit;
    bench.enable(true);
    std::vector<HostTxnPtr> requests;
    for (uint64_t page = 120; page < 124; page++) {
      requests.push_back(line_read(uint8_t(page & 15), page, 0, 2));
      requests.push_back(line_write(bench.rng, uint8_t(16 + (page & 15)), page, 5, 1));
    }
    for (auto& request : requests) bench.host.push(request);
    uint64_t pushed = bench.cycle;
    bench.drain();
    unsigned decerr = 0;
    for (auto& request : requests)
      decerr += request->write ? request->bresp == kDecerr : request->rresp.size() && request->rresp[0] == kDecerr;
    tb_note("page_count_change: PAGE_COUNT %llu, first request accepted %llu cycles after ENABLE, %u DECERR",
            (unsigned long long)limit, (unsigned long long)(requests[0]->accept_cycle - pushed), decerr);
    TB_CHECK(decerr == 2 * (124 - std::min<uint64_t>(limit, 124)), "%u DECERR answers with PAGE_COUNT %llu", decerr,
             (unsigned long long)limit);
  }
  bench.audit();
  print_stats(bench, "page_count_change");
}

// Every near area across a 4 GiB boundary and the class regions at the top of the far tier, so that the entry,
// frame, ring and bitmap address adders carry into the high address bits
TOP_TEST(layout_high_addresses) {
  Layout& l = bench.model.layout;
  l.page_count = 1024;
  l.frame_count = 128;
  l.table_base = 0x0FFFFE000ULL;
  l.bitmap_base = 0x3FFFFFC00ULL;
  l.ring_base = 0x7FFFF0000ULL;
  l.frame_base = 0x10FFFC0000ULL;
  uint64_t sectors = 0;
  for (unsigned c = 1; c < 8; c++) sectors += uint64_t(c) * l.class_slot_count[c];
  uint64_t next = (1ULL << 29) - sectors;
  for (unsigned c = 1; c < 8; c++) {
    l.class_sector_base[c] = next;
    next += uint64_t(c) * l.class_slot_count[c];
  }
  bench.clear_table();
  std::vector<uint64_t> pages;
  auto packable = far_contents(48);
  for (unsigned i = 0; i < 32; i++) {
    bench.preload_near(i, i % 4 == 3 ? random_page(bench.rng) : packable[i]);
    pages.push_back(i);
  }
  for (unsigned i = 0; i < 16; i++) {
    bench.preload_zero(512 + i);
    pages.push_back(512 + i);
  }
  for (unsigned i = 0; i < 16; i++) {
    bench.preload_far(768 + i, packable[32 + i], i % 3 == 0);
    pages.push_back(768 + i);
  }
  bench.start(true);
  set_policy(bench, 100, 40, 0, 0x10000, 0x10000);
  TrafficOptions options;
  options.write_percent = 40;
  const unsigned count = unsigned(bench.args.num("count", 600));
  random_traffic(bench, pages, options, count);
  quiesce(bench, 20000);
  auto counters = bench.read_counters();
  tb_note("layout_high_addresses: DEMOTION %u PROMOTION %u ZERO_PAGE %u INCOMPRESSIBLE %u ABORT %u EMPTY_RING %u, "
          "far writes %llu",
          counters[MTC_CNT_DEMOTION], counters[MTC_CNT_PROMOTION], counters[MTC_CNT_ZERO_PAGE],
          counters[MTC_CNT_INCOMPRESSIBLE], counters[MTC_CNT_ABORT], counters[MTC_CNT_EMPTY_RING],
          (unsigned long long)bench.far.stats.writes);
  TB_CHECK(counters[MTC_CNT_DEMOTION] > 0 && counters[MTC_CNT_PROMOTION] > 0, "DEMOTION %u PROMOTION %u, the run "
           "did not move pages both ways",
           counters[MTC_CNT_DEMOTION], counters[MTC_CNT_PROMOTION]);
  expect_log_codes(bench, "layout_high_addresses", {});
  bench.audit();
  save_and_audit(bench, "layout_high_addresses");
  print_stats(bench, "layout_high_addresses");
}
