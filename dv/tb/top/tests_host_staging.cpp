#include <lz4.h>

#include <set>

#include "mtc_regs.h"
#include "races.h"
#include "tests.h"

namespace {

// A few NEAR, ZERO and FAR pages, so that most requests meet another on one page or line
std::vector<uint64_t> crowded_pages(Bench& bench, unsigned near_pages, unsigned zero_pages, unsigned far_pages) {
  std::vector<uint64_t> pages;
  for (unsigned i = 0; i < near_pages; i++) {
    bench.preload_near(i, random_page(bench.rng));
    pages.push_back(i);
  }
  for (unsigned i = 0; i < zero_pages; i++) {
    bench.preload_zero(32 + i);
    pages.push_back(32 + i);
  }
  unsigned loaded = 0;
  for (auto& page : corpus_pages()) {
    if (loaded == far_pages) break;
    if (page.kind != PageClass::Elf && page.kind != PageClass::Python) continue;
    auto bytes = std::make_shared<PageBytes>(page.bytes);
    std::vector<char> out(4200);
    int length = LZ4_compress_default(reinterpret_cast<const char*>(bytes->data()), out.data(), 4096, 4200);
    if (length <= 0 || length > int(kStreamMax)) continue;
    bench.preload_far(48 + loaded, bytes);
    pages.push_back(48 + loaded);
    loaded++;
  }
  return pages;
}

}  // namespace

// Reads and writes of many IDs crowd onto a few pages and lines, with a short and uneven near latency, so that
// trackers finish, free and are taken again while the AR and AW stages wait
TOP_TEST(host_staging_crowd) {
  bench.model.layout.page_count = 64;
  bench.model.layout.frame_count = 48;
  bench.clear_table();
  auto pages = crowded_pages(bench, unsigned(bench.args.num("near_pages", 3)), unsigned(bench.args.num("zero_pages", 2)),
                             unsigned(bench.args.num("far_pages", 2)));
  if (bench.args.num("far_may_fail", 0) != 0) {
    for (uint64_t page : pages) {
      if (page < 48) continue;
      bench.model.page(page).may_error = true;
      bench.model.page(page).quarantine_on_error = false;
    }
  }
  bench.near.config.latency_min = unsigned(bench.args.num("near_min", 2));
  bench.near.config.latency_max = unsigned(bench.args.num("near_max", 24));
  bench.near.config.ready_percent = unsigned(bench.args.num("near_ready", 70));
  bench.far.config.latency_min = 10;
  bench.far.config.latency_max = 60;
  bench.start(bench.args.num("migrate", 0) != 0);
  if (bench.args.num("migrate", 0) != 0) {
    bench.apb_write(MTC_LOW_WATERMARK, 60);
    bench.apb_write(MTC_HIGH_WATERMARK, 20);
    bench.apb_write(MTC_SWEEP_INTERVAL, 2);
    bench.apb_write(MTC_BW_BYTES, 0x10000);
  }
  bench.host.config.valid_percent = unsigned(bench.args.num("valid", 100));
  bench.host.config.rready_percent = unsigned(bench.args.num("rready", 90));
  bench.host.config.bready_percent = unsigned(bench.args.num("bready", 90));

  TrafficOptions options;
  options.write_percent = unsigned(bench.args.num("write_percent", 50));
  options.ids = unsigned(bench.args.num("ids", 6));
  options.max_len = unsigned(bench.args.num("max_len", 7));
  options.narrow_percent = 40;
  unsigned count = unsigned(bench.args.num("count", 3000));
  for (unsigned i = 0; i < count; i++) {
    bench.host.push(random_txn(bench.rng, pages[bench.rng.below(unsigned(pages.size()))], options));
    if (i % 200 == 199) bench.run(bench.rng.below(100));
  }
  bench.drain(800000);
  if (bench.args.num("migrate", 0) != 0) {
    bench.enable(true, false);
    bench.run(20000);
  }
  print_stats(bench, "host_staging_crowd");
  std::set<unsigned> allowed;
  if (bench.args.num("far_may_fail", 0) != 0) allowed.insert(MTC_ERR_JOB_TIMEOUT);
  expect_log_codes(bench, "host_staging_crowd", allowed);
  bench.audit();
}

// The crowd of the test above on FAR and ZERO pages whose demand jobs may run out of JOB_TIMEOUT. A timed-out read
// ends poisoned, a write waiting on a timed-out job answers SLVERR and the page keeps its state, but no frame or slot
// may be freed twice or handed out twice.
TOP_TEST(host_staging_timeouts) {
  bench.model.layout.page_count = 64;
  bench.model.layout.frame_count = 48;
  bench.clear_table();
  auto pages = crowded_pages(bench, unsigned(bench.args.num("near_pages", 2)), unsigned(bench.args.num("zero_pages", 0)),
                             unsigned(bench.args.num("far_pages", 6)));
  for (uint64_t page : pages) {
    if (page < 32) continue;
    bench.model.page(page).may_error = true;
    bench.model.page(page).quarantine_on_error = false;
  }
  bench.near.config.latency_min = unsigned(bench.args.num("near_min", 2));
  bench.near.config.latency_max = unsigned(bench.args.num("near_max", 24));
  bench.near.config.ready_percent = unsigned(bench.args.num("near_ready", 70));
  bench.far.config.latency_min = 10;
  bench.far.config.latency_max = 60;
  bool migrate = bench.args.num("migrate", 0) != 0;
  bench.start(migrate);
  if (migrate) {
    bench.apb_write(MTC_LOW_WATERMARK, 60);
    bench.apb_write(MTC_HIGH_WATERMARK, 20);
    bench.apb_write(MTC_SWEEP_INTERVAL, 2);
    bench.apb_write(MTC_BW_BYTES, 0x10000);
  }
  bench.host.config.valid_percent = 100;

  TrafficOptions options;
  options.write_percent = unsigned(bench.args.num("write_percent", 0));
  options.ids = unsigned(bench.args.num("ids", 6));
  options.max_len = unsigned(bench.args.num("max_len", 7));
  unsigned count = unsigned(bench.args.num("count", 400));
  for (unsigned i = 0; i < count; i++) {
    bench.host.push(random_txn(bench.rng, pages[bench.rng.below(unsigned(pages.size()))], options));
    if (i % 100 == 99) bench.run(bench.rng.below(100));
  }
  bench.drain(800000);
  if (migrate) {
    bench.enable(true, false);
    bench.run(20000);
  }
  print_stats(bench, "host_staging_timeouts");
  auto counters = bench.read_counters();
  tb_note("host_staging_timeouts: JOB_TIMEOUT %u, ALLOC_FAULT %u, RETIRED %u, NEAR_SLVERR %u", counters[MTC_CNT_JOB_TIMEOUT],
          counters[MTC_CNT_ALLOC_FAULT], counters[MTC_CNT_RETIRED], counters[MTC_CNT_NEAR_SLVERR]);
  TB_CHECK(counters[MTC_CNT_ALLOC_FAULT] == 0 && counters[MTC_CNT_RETIRED] == 0 && counters[MTC_CNT_NEAR_SLVERR] == 0,
           "the allocator or the near tier reported faults after jobs timed out");
  unsigned timeouts = 0;
  expect_log_codes(bench, "host_staging_timeouts", {MTC_ERR_JOB_TIMEOUT}, &timeouts);
  tb_note("host_staging_timeouts: %u JOB_TIMEOUT reports", timeouts);
}

// Whole-page reads of cold FAR pages and whole-page writes of ZERO pages with a near latency of 300 cycles, so that
// metadata fills outlast the lookup backstop and the retried lookups meet the fills that start their demand jobs
TOP_TEST(host_far_read_slow_near) {
  Layout& l = bench.model.layout;
  l.page_count = 128;
  l.frame_count = 48;
  bench.clear_table();
  std::vector<uint64_t> far_pages, zero_pages;
  for (uint64_t page = 16; page < 24; page++) {
    bench.preload_zero(page);
    zero_pages.push_back(page);
  }
  for (auto& corpus : corpus_pages()) {
    if (far_pages.size() == 12) break;
    if (corpus.kind != PageClass::Elf && corpus.kind != PageClass::Python) continue;
    auto bytes = std::make_shared<PageBytes>(corpus.bytes);
    std::vector<char> out(4200);
    int length = LZ4_compress_default(reinterpret_cast<const char*>(bytes->data()), out.data(), 4096, 4200);
    if (length <= 0 || length > int(kStreamMax)) continue;
    uint64_t page = 32 + far_pages.size();
    bench.preload_far(page, bytes);
    far_pages.push_back(page);
  }
  unsigned near_latency = unsigned(bench.args.num("near_latency", 300));
  bench.near.config.latency_min = near_latency;
  bench.near.config.latency_max = near_latency + 40;
  bench.near.config.ready_percent = 100;
  bench.start();
  bench.host.config.valid_percent = 100;

  for (size_t i = 0; i < far_pages.size(); i++) {
    bench.host.push(line_read(uint8_t(i & 15), far_pages[i], 0, 64));
    if (i < zero_pages.size()) bench.host.push(line_write(bench.rng, uint8_t(i & 15), zero_pages[i], 0, 64));
  }
  bench.drain(400000);
  for (uint64_t page : far_pages) bench.host.push(line_read(uint8_t(page & 15), page, 0, 64));
  for (uint64_t page : zero_pages) bench.host.push(line_read(uint8_t(page & 15), page, 0, 64));
  bench.drain(400000);
  print_stats(bench, "host_far_read_slow_near");
  expect_log_codes(bench, "host_far_read_slow_near", {});
  bench.audit();
}
