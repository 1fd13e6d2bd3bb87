#include "mtc_regs.h"
#include "races.h"

namespace {

const char* const kSourceNames[4] = {"metadata", "host", "allocator", "migration"};

// Near AWs, and W beats taken in the cycle of their own AW with no earlier write open, by source
struct SameCycleWrites {
  unsigned open = 0;
  uint64_t by_source[4] = {};
  uint64_t aw_by_source[4] = {};

  void sample(Vmtc_top* top) {
    bool aw_fire = top->near_awvalid_o && top->near_awready_i;
    bool w_fire = top->near_wvalid_o && top->near_wready_i;
    if (aw_fire) aw_by_source[(top->near_awid_o >> 6) & 3]++;
    if (aw_fire && w_fire && open == 0) by_source[(top->near_awid_o >> 6) & 3]++;
    open += aw_fire;
    if (w_fire && top->near_wlast_o) open--;
  }

  uint64_t total() const { return by_source[0] + by_source[1] + by_source[2] + by_source[3]; }
};

}  // namespace

// A near memory that keeps AWREADY and WREADY high takes a single-beat write's AW and W in one cycle. Mixed
// traffic over NEAR, ZERO and FAR pages, dirty entries evicted from crowded cache sets, allocator traffic and
// sweep demotions then run against it, and every W beat must stay with its own AW.
TOP_TEST(near_write_ready_with_aw) {
  Layout& l = bench.model.layout;
  l.page_count = 8192;
  l.frame_count = 160;
  bench.clear_table();

  // Compressible NEAR pages, six ZERO pages in each of eight cache sets, FAR pages
  std::vector<uint64_t> pages;
  auto contents = far_contents(48);
  for (unsigned page = 0; page < 32; page++) {
    bench.preload_near(page, contents[16 + page]);
    pages.push_back(page);
  }
  std::vector<uint64_t> zero_pages;
  for (uint64_t way = 0; way < 6; way++)
    for (uint64_t set = 40; set < 48; set++) {
      uint64_t page = set + 1024 * way;
      bench.preload_zero(page);
      zero_pages.push_back(page);
      pages.push_back(page);
    }
  for (unsigned i = 0; i < 16; i++) {
    bench.preload_far(64 + i, contents[i], i % 3 == 0);
    pages.push_back(64 + i);
  }

  bench.near.config.ready_percent = 100;
  bench.near.config.write_ready_always = true;
  SameCycleWrites same_cycle;
  bench.on_cycle = [&] { same_cycle.sample(bench.top); };
  bench.start();

  // The first near writes of the run find no write open
  bench.host.push(line_write(bench.rng, 1, zero_pages[0], 5, 1));
  bench.drain();
  bench.host.push(line_read(2, zero_pages[0], 0, 64));
  bench.drain();

  // The sweep demotes the untouched NEAR pages at the start of its first turn
  sweep_demoting(bench, uint32_t(l.frame_count));
  bench.run(4000);

  // Host traffic of every kind, with the sweep still running
  TrafficOptions options;
  options.write_percent = 45;
  options.ids = 16;
  random_traffic(bench, pages, options, unsigned(bench.args.num("count", 1000)));
  bench.enable(true, false);
  bench.run(20000);

  auto counters = bench.read_counters();
  auto& aw = same_cycle.aw_by_source;
  tb_note("near_write_ready_with_aw: W beats taken with their AW: %llu (metadata %llu, host %llu, allocator %llu, "
          "migration %llu), near AW by source %llu %llu %llu %llu, far AR %llu AW %llu, PROMOTION %u DEMOTION %u "
          "ZERO_PAGE %u",
          (unsigned long long)same_cycle.total(), (unsigned long long)same_cycle.by_source[0],
          (unsigned long long)same_cycle.by_source[1], (unsigned long long)same_cycle.by_source[2],
          (unsigned long long)same_cycle.by_source[3], (unsigned long long)aw[0], (unsigned long long)aw[1],
          (unsigned long long)aw[2], (unsigned long long)aw[3],
          (unsigned long long)bench.far.stats.reads, (unsigned long long)bench.far.stats.writes,
          counters[MTC_CNT_PROMOTION], counters[MTC_CNT_DEMOTION], counters[MTC_CNT_ZERO_PAGE]);
  TB_CHECK(bench.near.stats.w_with_aw > 0 && same_cycle.total() > 0,
           "no near W beat was taken in the cycle of its AW, so the case was not reached");
  TB_CHECK(aw[0] > 0 && aw[2] > 0, "no metadata write-back or no allocator write in the run");
  TB_CHECK(bench.far.stats.reads > 0 && bench.far.stats.writes > 0 && counters[MTC_CNT_DEMOTION] > 0,
           "the run had %llu far reads, %llu far writes and %u demotions", (unsigned long long)bench.far.stats.reads,
           (unsigned long long)bench.far.stats.writes, counters[MTC_CNT_DEMOTION]);

  // The flush writes back every dirty entry, again against the same memory
  print_stats(bench, "near_write_ready_with_aw");
  bench.audit();
  for (unsigned source = 0; source < 4; source++)
    if (!same_cycle.by_source[source])
      tb_note("near_write_ready_with_aw: no %s write went out with its AW", kSourceNames[source]);
  bench.on_cycle = nullptr;
}
