#include <lz4.h>

#include "mtc_regs.h"
#include "tests.h"

namespace {

HostTxnPtr bounded_line_access(Bench& bench, uint8_t id, uint64_t page, unsigned max_lines, bool write) {
  unsigned lines = 1 + bench.rng.below(std::min(max_lines, 64u));
  unsigned first = bench.rng.below(64 - lines + 1);
  return write ? line_write(bench.rng, id, page, first, lines) : line_read(id, page, first, lines);
}

bool fits_far(const PageBytes& page) {
  std::vector<char> out(LZ4_compressBound(4096));
  int length = LZ4_compress_default(reinterpret_cast<const char*>(page.data()), out.data(), 4096, int(out.size()));
  return length > 0 && length <= int(kStreamMax);
}

// Pages whose table entry says FAR, read after a flush
std::vector<uint64_t> far_in_table(Bench& bench, const std::vector<uint64_t>& pages) {
  uint32_t status = bench.command(MTC_OP_FLUSH);
  TB_CHECK(!(status & MTC_CMD_STATUS_ERROR), "FLUSH ended with an error (CMD_STATUS %#x)", status);
  std::vector<uint64_t> found;
  for (auto page : pages) {
    SecdedResult decoded = secded_decode(bench.read_raw_entry(page));
    TB_CHECK(decoded.kind == SecdedResult::kClean, "page %#llx entry has syndrome %#x", (unsigned long long)page,
             decoded.syndrome);
    if (unpack_fields(decoded.corrected).state == kFar) found.push_back(page);
  }
  return found;
}

}  // namespace

// Every path between the tiers with host traffic around it: far reads that
// promote, mixed reads and writes, demotions by the sweep and promotions of
// the demoted pages, with every beat checked against the model. +max_lines
// bounds the lines of a burst for builds with fewer line slots.
TOP_TEST(tier_round_trip) {
  unsigned max_lines = unsigned(bench.args.num("max_lines", 64));
  bench.model.layout.page_count = 1024;
  bench.model.layout.frame_count = 128;
  bench.clear_table();

  // Compressible and random NEAR pages, ZERO pages and FAR pages
  std::vector<uint64_t> pages, far_pages;
  for (unsigned i = 0; i < 24; i++) {
    bench.preload_near(i, corpus_page(PageClass::Elf, i));
    pages.push_back(i);
  }
  for (unsigned i = 24; i < 40; i++) {
    bench.preload_near(i, random_page(bench.rng));
    pages.push_back(i);
  }
  for (unsigned i = 0; i < 8; i++) {
    bench.preload_zero(512 + i);
    pages.push_back(512 + i);
  }
  for (auto& page : corpus_pages()) {
    if (far_pages.size() == 16) break;
    if (page.kind != PageClass::Python || !fits_far(page.bytes)) continue;
    uint64_t number = 768 + far_pages.size();
    bench.preload_far(number, std::make_shared<PageBytes>(page.bytes), far_pages.size() % 3 == 0);
    far_pages.push_back(number);
    pages.push_back(number);
  }
  TB_CHECK(far_pages.size() == 16, "corpus has only %zu compressible Python pages", far_pages.size());
  bench.start();

  // Far reads, each promoting its page. A promotion is counted once its
  // frame is written, which is after the read has its data.
  for (auto page : far_pages) bench.host.push(bounded_line_access(bench, uint8_t(page), page, max_lines, false));
  bench.drain();
  bench.run(5000);
  auto counters = bench.read_counters();
  TB_CHECK(counters[MTC_CNT_PROMOTION] == far_pages.size(), "far reads: PROMOTION counter %u for %zu FAR pages",
           counters[MTC_CNT_PROMOTION], far_pages.size());
  uint64_t far_reads = bench.far.stats.reads;
  TB_CHECK(far_reads >= far_pages.size(), "far reads: %llu far ARs for %zu FAR pages", (unsigned long long)far_reads,
           far_pages.size());

  // Mixed host traffic over every kind of page
  TrafficOptions options;
  options.write_percent = 40;
  unsigned count = unsigned(bench.args.num("count", 600));
  for (unsigned i = 0; i < count; i++) {
    bench.host.push(bounded_txn(bench.rng, pages[bench.rng.below(unsigned(pages.size()))], options, max_lines));
    if (i % 100 == 99) bench.run(bench.rng.below(400));
  }
  bench.drain(400000);

  // Demotions by the sweep, with a trickle of traffic to the random pages
  sweep_demoting(bench, 200);
  for (unsigned round = 0; round < 40; round++) {
    for (unsigned i = 0; i < 10; i++)
      bench.host.push(bounded_txn(bench.rng, 24 + bench.rng.below(16), options, max_lines));
    bench.drain(400000);
    bench.run(2000);
    if (bench.read_counters()[MTC_CNT_DEMOTION] >= 8) break;
  }
  bench.enable(true, false);
  bench.run(20000);
  bench.drain(400000);
  auto demoted = far_in_table(bench, pages);
  counters = bench.read_counters();
  TB_CHECK(counters[MTC_CNT_DEMOTION] > 0, "the sweep demoted nothing");
  TB_CHECK(!demoted.empty(), "DEMOTION counter %u, and no page is FAR in the table", counters[MTC_CNT_DEMOTION]);

  // Each demoted page comes back with one read or one write
  uint32_t promotions_before = counters[MTC_CNT_PROMOTION];
  for (size_t i = 0; i < demoted.size(); i++)
    bench.host.push(bounded_line_access(bench, uint8_t(i), demoted[i], max_lines, i % 2 == 1));
  bench.drain();
  bench.run(5000);
  counters = bench.read_counters();
  TB_CHECK(counters[MTC_CNT_PROMOTION] - promotions_before == demoted.size(),
           "promotions: PROMOTION counter went up by %u for %zu demoted pages",
           counters[MTC_CNT_PROMOTION] - promotions_before, demoted.size());
  TB_CHECK(far_in_table(bench, demoted).empty(), "a demoted page is still FAR after its access");

  tb_note("tier_round_trip: %zu far pages promoted, DEMOTION %u, %zu demoted pages promoted again, "
          "ZERO_PAGE %u INCOMPRESSIBLE %u, far ARs %llu",
          far_pages.size(), counters[MTC_CNT_DEMOTION], demoted.size(), counters[MTC_CNT_ZERO_PAGE],
          counters[MTC_CNT_INCOMPRESSIBLE], (unsigned long long)bench.far.stats.reads);
  print_stats(bench, "tier_round_trip");
  bench.audit();
}
