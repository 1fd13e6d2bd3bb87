#include "mtc_regs.h"
#include "tests.h"

namespace {

constexpr uint64_t kNearPages = 64;

void near_setup(Bench& bench, unsigned pages = kNearPages) {
  bench.clear_table();
  preload_near_range(bench, 0, pages);
  bench.start();
}

void random_traffic(Bench& bench, unsigned count, unsigned pages, const TrafficOptions& options) {
  for (unsigned i = 0; i < count; i++) bench.host.push(random_txn(bench.rng, bench.rng.below(pages), options));
  bench.drain();
}

}  // namespace

TOP_TEST(near_smoke) {
  near_setup(bench, 4);
  for (unsigned page = 0; page < 4; page++) bench.host.push(line_read(1, page, 0, 64));
  bench.drain();
  for (unsigned page = 0; page < 4; page++) bench.host.push(line_write(bench.rng, 2, page, 8, 4));
  for (unsigned page = 0; page < 4; page++) bench.host.push(line_read(3, page, 0, 64));
  bench.drain();
  print_stats(bench, "near_smoke");
  TB_CHECK(bench.model.stats.beats_checked == 512, "expected 512 checked beats");
  bench.audit();
}

// Every burst type and size, with strobes, over a few pages
TOP_TEST(near_bursts) {
  near_setup(bench);
  TrafficOptions options;
  options.narrow_percent = 60;
  options.max_len = 255;
  random_traffic(bench, unsigned(bench.args.num("count", 1000)), kNearPages, options);
  print_stats(bench, "near_bursts");
  bench.audit();
}

// Two IDs and a wide latency spread, so responses would reorder without the per-ID rule
TOP_TEST(near_order) {
  bench.near.config.latency_min = 5;
  bench.near.config.latency_max = 200;
  near_setup(bench);
  TrafficOptions options;
  options.ids = 2;
  options.full_lines = true;
  options.max_len = 7;
  options.write_percent = 40;
  random_traffic(bench, 2000, kNearPages, options);
  print_stats(bench, "near_order");
  bench.audit();
}

// Read after write, write after read and write after write on shared lines
TOP_TEST(hazards) {
  near_setup(bench, 4);
  unsigned pairs = 0;
  for (unsigned round = 0; round < 600; round++) {
    uint64_t page = bench.rng.below(4);
    unsigned line = bench.rng.below(60);
    unsigned kind = round % 3;
    uint8_t first_id = uint8_t(bench.rng.below(8)), second_id = uint8_t(8 + bench.rng.below(8));
    unsigned first_lines = 1 + bench.rng.below(4), second_lines = 1 + bench.rng.below(4);
    unsigned second_line = line + bench.rng.below(first_lines);
    if (second_line + second_lines > 64) second_line = 64 - second_lines;
    bool first_write = kind != 1;
    bool second_write = kind != 0;
    bench.host.push(first_write ? line_write(bench.rng, first_id, page, line, first_lines)
                                : line_read(first_id, page, line, first_lines));
    bench.host.push(second_write ? line_write(bench.rng, second_id, page, second_line, second_lines)
                                 : line_read(second_id, page, second_line, second_lines));
    // A narrow write into the same line keeps the merge honest
    if (round % 5 == 0) bench.host.push(make_write(second_id, (page << 12) + 64 * line + 8, 3, 2, kIncr, bench.rng, false));
    if (round % 5 == 0) bench.host.push(make_read(first_id, (page << 12) + 64 * line, 15, 2, kIncr));
    pairs++;
    if (round % 50 == 49) bench.drain();
  }
  bench.drain();
  print_stats(bench, "hazards");
  tb_note("hazards: %u read/write pairs on shared lines", pairs);
  bench.audit();
}

// Pages at or above PAGE_COUNT answer DECERR with no memory access
TOP_TEST(decerr) {
  near_setup(bench, 4);

  // Allocator ring and bitmap traffic runs on its own, so only the other sources count
  uint64_t request_bursts = 0;
  auto count = [&](uint8_t id, uint64_t, unsigned) { request_bursts += (id >> 6) != 2; };
  bench.near.on_ar = count;
  bench.near.on_aw = count;
  uint64_t limit = bench.model.layout.page_count;
  for (unsigned i = 0; i < 40; i++) {
    uint64_t page = limit + bench.rng.below(1000) + (i % 4 == 0 ? (1ULL << 26) : 0);
    if (i % 10 == 0) page = (1ULL << 27) - 1;
    bench.host.push(i % 2 ? line_read(uint8_t(i), page, bench.rng.below(32), 4)
                          : line_write(bench.rng, uint8_t(i), page, bench.rng.below(32), 4));
  }
  bench.drain();
  print_stats(bench, "decerr");
  TB_CHECK(bench.model.stats.decerr == 80, "expected 80 DECERR beats, saw %llu",
           (unsigned long long)bench.model.stats.decerr);
  TB_CHECK(request_bursts == 0, "DECERR traffic reached the near tier (%llu bursts)",
           (unsigned long long)request_bursts);
}

// A disabled block answers SLVERR with poison and touches no memory
TOP_TEST(disabled) {
  near_setup(bench, 4);
  bench.enable(false);
  uint64_t near_before = bench.near.stats.reads + bench.near.stats.writes;
  for (unsigned i = 0; i < 8; i++) bench.host.push(line_read(uint8_t(i), i % 4, 0, 2));
  for (unsigned i = 0; i < 8; i++) bench.host.push(line_write(bench.rng, uint8_t(i), i % 4, 0, 2));
  bench.drain();
  TB_CHECK(bench.model.stats.poisoned == 16, "expected 16 poisoned beats, saw %llu",
           (unsigned long long)bench.model.stats.poisoned);
  TB_CHECK(bench.near.stats.reads + bench.near.stats.writes == near_before, "disabled block accessed the near tier");
  bench.enable(true);
  for (unsigned i = 0; i < 4; i++) bench.host.push(line_read(uint8_t(i), i, 0, 64));
  bench.drain();
  print_stats(bench, "disabled");
  bench.audit();
}

// ZERO pages read as zeros without memory traffic, and a write zero-fills a frame
TOP_TEST(zero_pages) {
  bench.clear_table();
  preload_near_range(bench, 0, 4);
  for (uint64_t page = 4; page < 36; page++) bench.preload_zero(page);
  bench.start();
  uint32_t free_before = bench.apb_read(MTC_FREE_FRAMES);

  uint64_t host_near_reads = 0;
  bench.near.on_ar = [&](uint8_t id, uint64_t, unsigned) { host_near_reads += (id >> 6) == 1; };
  for (uint64_t page = 4; page < 36; page++) bench.host.push(line_read(uint8_t(page), page, 0, 64));
  bench.drain();
  TB_CHECK(host_near_reads == 0, "ZERO page reads issued %llu host near reads", (unsigned long long)host_near_reads);

  // Writes to 16 ZERO pages, partial lines, then read whole pages back
  for (uint64_t page = 4; page < 20; page++)
    bench.host.push(make_write(uint8_t(page), (page << 12) + 64 * 5 + 4, 3, 2, kIncr, bench.rng, true));
  bench.drain();
  for (uint64_t page = 4; page < 20; page++) bench.host.push(line_read(uint8_t(page), page, 0, 64));
  bench.drain();
  uint32_t free_after = bench.apb_read(MTC_FREE_FRAMES);
  tb_note("zero_pages: free frames %u before, %u after 16 zero fills", free_before, free_after);
  TB_CHECK(free_before - free_after == 16, "16 zero fills took %d frames", int(free_before - free_after));
  print_stats(bench, "zero_pages");
  bench.audit();
}

// Back-to-back writes to one ZERO page must share one zero-fill job and one frame
TOP_TEST(zero_back_to_back) {
  bench.clear_table();
  preload_near_range(bench, 0, 2);
  for (uint64_t page = 8; page < 24; page++) bench.preload_zero(page);
  bench.start();
  bench.host.config.valid_percent = 100;
  uint32_t free_before = bench.apb_read(MTC_FREE_FRAMES);
  for (uint64_t page = 8; page < 24; page++) {
    bench.host.push(line_write(bench.rng, 1, page, 0, 1));
    bench.host.push(line_write(bench.rng, 2, page, 0, 1));
    bench.host.push(line_write(bench.rng, 3, page, 33, 2));
    bench.host.push(line_read(4, page, 0, 64));
    bench.drain();
  }
  uint32_t free_after = bench.apb_read(MTC_FREE_FRAMES);
  tb_note("zero_back_to_back: free frames %u before, %u after 16 pages", free_before, free_after);
  TB_CHECK(free_before - free_after == 16, "16 pages took %d frames", int(free_before - free_after));
  print_stats(bench, "zero_back_to_back");
  bench.audit();
}

// QUARANTINED pages fail every access until released
TOP_TEST(quarantined) {
  bench.clear_table();
  preload_near_range(bench, 0, 4);
  for (uint64_t page = 4; page < 12; page++) {
    EntryFields fields;
    fields.state = kQuarantined;
    bench.write_entry(page, fields);
    bench.model.page(page).quarantined_since = 0;
  }
  bench.start();
  uint64_t host_near_writes = 0;
  bench.near.on_aw = [&](uint8_t id, uint64_t, unsigned) { host_near_writes += (id >> 6) == 1; };
  for (uint64_t page = 4; page < 12; page++) {
    bench.host.push(line_read(uint8_t(page), page, 0, 8));
    bench.host.push(line_write(bench.rng, uint8_t(page), page, 0, 8));
  }
  bench.drain();
  TB_CHECK(bench.model.stats.poisoned == 64, "expected 64 poisoned beats, saw %llu",
           (unsigned long long)bench.model.stats.poisoned);
  TB_CHECK(bench.model.stats.writes_failed == 8, "expected 8 failed writes");
  TB_CHECK(host_near_writes == 0, "writes to QUARANTINED pages reached the near tier");

  // Quarantine a NEAR page by command, then release two pages
  bench.command(MTC_OP_QUARANTINE, 1);
  bench.model.page(1).quarantined_since = bench.cycle;
  bench.host.push(line_read(1, 1, 0, 4));
  bench.drain();
  for (uint64_t page : {1, 4}) {
    uint32_t status = bench.command(MTC_OP_RELEASE, page);
    TB_CHECK(!(status & MTC_CMD_STATUS_ERROR), "RELEASE of page %llu failed", (unsigned long long)page);
    bench.model.release(page, bench.cycle);
  }
  for (uint64_t page : {1, 4}) {
    bench.host.push(line_read(7, page, 0, 64));
    bench.host.push(line_write(bench.rng, 8, page, 3, 2));
    bench.host.push(line_read(9, page, 0, 64));
  }
  bench.drain();
  print_stats(bench, "quarantined");
  bench.audit();
}
