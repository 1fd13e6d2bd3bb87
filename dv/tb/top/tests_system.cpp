#include <lz4.h>

#include "mtc_regs.h"
#include "tests.h"

namespace {

std::vector<uint64_t> mixed_setup(Bench& bench, unsigned near_pages, unsigned zero_pages, unsigned far_pages) {
  std::vector<uint64_t> pages;
  for (unsigned i = 0; i < near_pages; i++) {
    bench.preload_near(i, random_page(bench.rng));
    pages.push_back(i);
  }
  for (unsigned i = 0; i < zero_pages; i++) {
    bench.preload_zero(512 + i);
    pages.push_back(512 + i);
  }
  unsigned loaded = 0;
  for (auto& page : corpus_pages()) {
    if (loaded == far_pages) break;
    if (page.kind != PageClass::Elf && page.kind != PageClass::Python && page.kind != PageClass::Repeat) continue;
    auto bytes = std::make_shared<PageBytes>(page.bytes);
    std::vector<char> out(4200);
    int length = LZ4_compress_default(reinterpret_cast<const char*>(bytes->data()), out.data(), 4096, 4200);
    if (length <= 0 || length > int(kStreamMax)) continue;
    bench.preload_far(768 + loaded, bytes, loaded % 3 == 0);
    pages.push_back(768 + loaded);
    loaded++;
  }
  return pages;
}

}  // namespace

// Random traffic of every kind over NEAR, ZERO and FAR pages
TOP_TEST(random_mix) {
  bench.clear_table();
  auto pages = mixed_setup(bench, 48, 24, 24);
  bench.start();
  TrafficOptions options;
  options.write_percent = 40;
  options.ids = 32;
  unsigned count = unsigned(bench.args.num("count", 1500));
  for (unsigned i = 0; i < count; i++) {
    bench.host.push(random_txn(bench.rng, pages[bench.rng.below(unsigned(pages.size()))], options));
    if (i % 500 == 499) bench.run(bench.rng.below(400));
  }
  bench.drain(400000);
  auto counters = bench.read_counters();
  tb_note("random_mix: PROMOTION %u, SERVE %u", counters[MTC_CNT_PROMOTION], counters[MTC_CNT_SERVE]);
  print_stats(bench, "random_mix");
  bench.audit();
}

// Random traffic while the sweep demotes and promotes pages in the background
TOP_TEST(migrate_random) {
  // A small page space keeps one turn of the CLOCK hand short
  bench.model.layout.page_count = 1024;
  bench.model.layout.frame_count = 128;
  bench.clear_table();
  auto pages = mixed_setup(bench, 64, 16, 16);
  bench.start(true);
  bench.apb_write(MTC_LOW_WATERMARK, 100);
  bench.apb_write(MTC_HIGH_WATERMARK, 40);
  bench.apb_write(MTC_SWEEP_INTERVAL, 4);
  bench.apb_write(MTC_BW_BYTES, 0x10000);
  TrafficOptions options;
  options.write_percent = 40;
  options.ids = 16;
  unsigned count = unsigned(bench.args.num("count", 1200));
  random_traffic(bench, pages, options, count);

  // Quiesce before the audit, so no job is halfway
  bench.enable(true, false);
  bench.run(20000);
  auto counters = bench.read_counters();
  tb_note("migrate_random: DEMOTION %u PROMOTION %u ZERO_PAGE %u INCOMPRESSIBLE %u ABORT %u EMPTY_RING %u PREEMPT %u, "
          "far writes %llu",
          counters[MTC_CNT_DEMOTION], counters[MTC_CNT_PROMOTION], counters[MTC_CNT_ZERO_PAGE],
          counters[MTC_CNT_INCOMPRESSIBLE], counters[MTC_CNT_ABORT], counters[MTC_CNT_EMPTY_RING],
          counters[MTC_CNT_PREEMPT], (unsigned long long)bench.far.stats.writes);
  TB_CHECK(counters[MTC_CNT_DEMOTION] > 0, "no demotion in the whole run");
  print_stats(bench, "migrate_random");
  bench.audit();
}

// Reset in mid-traffic, an access in the first cycle after reset, then normal service again
TOP_TEST(reset_mid_traffic) {
  bench.clear_table();
  auto pages = mixed_setup(bench, 32, 8, 8);
  bench.start();
  TrafficOptions options;
  options.write_percent = 50;
  for (unsigned i = 0; i < 400; i++) bench.host.push(random_txn(bench.rng, pages[bench.rng.below(unsigned(pages.size()))], options));
  bench.run(150 + bench.rng.below(300));
  unsigned in_flight = bench.host.outstanding();
  unsigned near_in_flight = bench.near.outstanding();

  // Reads in the first cycle after reset find a disabled block
  bench.host.config.valid_percent = 100;
  bench.strict_reset = true;
  bench.reset(5);
  bench.model.forget_history();
  auto first = line_read(1, 0, 0, 1);
  auto first_write = line_write(bench.rng, 2, 0, 1, 1);
  bench.host.push(first);
  bench.host.push(first_write);
  bench.host.drive();
  bench.drain();
  TB_CHECK(first->rpoison[0] && first->rresp[0] == kSlverr, "read after reset was not SLVERR with poison");
  TB_CHECK(first_write->bresp == kSlverr, "write after reset answered %u", first_write->bresp);
  TB_CHECK(bench.apb_read(MTC_ID) == MTC_ID_VALUE, "ID register after reset");
  TB_CHECK(bench.apb_read(MTC_CTRL) == 0 && bench.apb_read(MTC_PAGE_COUNT) == 0, "registers kept values over reset");

  // Fresh table and pages, the way software brings the block back
  bench.frames_used = 0;
  for (auto& used : bench.slots_used) used = 0;
  bench.clear_table();
  pages = mixed_setup(bench, 32, 8, 8);
  bench.start();
  for (unsigned i = 0; i < 400; i++) bench.host.push(random_txn(bench.rng, pages[bench.rng.below(unsigned(pages.size()))], options));
  bench.drain();
  tb_note("reset_mid_traffic: reset with %u host and %u near transactions in flight", in_flight, near_in_flight);
  print_stats(bench, "reset_mid_traffic");
  bench.audit();
}

// Errors of several kinds, then the log, counters and interrupts over APB
TOP_TEST(error_log) {
  bench.clear_table();
  preload_near_range(bench, 0, 8);
  // One entry per 64-byte table line, so a fault on a line hits one page
  const uint64_t double_page = 20, fill_page = 24, range_page = 28, near_page = 3;
  bench.preload_near(double_page, random_page(bench.rng));
  Entry128 entry = bench.read_raw_entry(double_page);
  entry.flip(5);
  entry.flip(90);
  bench.write_raw_entry(double_page, entry);
  unsigned syndrome = secded_decode(entry).syndrome;
  bench.model.page(double_page).quarantined_since = 0;
  bench.preload_near(fill_page, random_page(bench.rng));
  MemFault fill;
  fill.low = bench.model.layout.entry_addr(fill_page);
  fill.high = fill.low + 16;
  fill.count = 1;
  bench.near.faults.push_back(fill);
  bench.model.page(fill_page).quarantined_since = 0;
  EntryFields range;
  range.state = kNear;
  range.frame = uint32_t(bench.model.layout.frame_count + 5);
  bench.write_entry(range_page, range);
  bench.model.page(range_page).quarantined_since = 0;
  bench.start();

  // Near SLVERR on one line of a host read
  bench.host.push(line_read(0, near_page, 0, 1));
  bench.drain();
  MemFault host_line;
  host_line.low = bench.model.layout.frame_addr(3) + 64 * 9;
  host_line.high = host_line.low + 64;
  host_line.count = 1;
  bench.near.faults.push_back(host_line);
  bench.model.page(near_page).may_poison_lines.insert(9);

  std::vector<std::pair<uint64_t, unsigned>> expected = {{double_page, MTC_ERR_META_UNCORRECTED},
                                                         {fill_page, MTC_ERR_META_FILL_SLVERR},
                                                         {range_page, MTC_ERR_META_RANGE},
                                                         {near_page, MTC_ERR_HOST_NEAR_SLVERR}};
  HostTxnPtr near_read;
  for (auto& [page, code] : expected) {
    auto read = line_read(1, page, 8, 2);
    if (page == near_page) near_read = read;
    bench.host.push(read);
    bench.drain();
  }
  TB_CHECK(near_read->rpoison[1] && !near_read->rpoison[0], "near SLVERR did not poison exactly its line");

  uint32_t head = bench.apb_read(MTC_LOG_HEAD);
  unsigned held = (head & MTC_LOG_HEAD_COUNT_MASK) >> MTC_LOG_HEAD_COUNT_SHIFT;
  TB_CHECK(held == expected.size(), "LOG_HEAD.COUNT %u, expected %zu", held, expected.size());
  TB_CHECK(bench.apb_read(MTC_STATUS) & MTC_STATUS_LOG_VALID, "STATUS.LOG_VALID clear with a full log");
  auto log = bench.pop_log();
  TB_CHECK(log.size() == expected.size(), "%zu log entries, expected %zu", log.size(), expected.size());
  unsigned expected_source[] = {MTC_SRC_META, MTC_SRC_META, MTC_SRC_META, MTC_SRC_HOST};
  for (size_t i = 0; i < log.size(); i++) {
    tb_note("error_log: entry %zu code %u source %u page %#llx syndrome %#x quarantined %d", i, log[i].code,
            log[i].source, (unsigned long long)log[i].page, log[i].syndrome, log[i].quarantined);
    TB_CHECK(log[i].code == expected[i].second && log[i].page == expected[i].first, "log entry %zu is code %u page %#llx",
             i, log[i].code, (unsigned long long)log[i].page);
    TB_CHECK(log[i].source == expected_source[i], "log entry %zu has source %u", i, log[i].source);
    TB_CHECK(log[i].quarantined == (i < 3), "log entry %zu quarantined flag %d", i, log[i].quarantined);
  }
  TB_CHECK((log[0].syndrome & 0xff) == syndrome, "double-bit syndrome %#x, expected %#x", log[0].syndrome, syndrome);
  TB_CHECK(!(bench.apb_read(MTC_LOG_HEAD) & MTC_LOG_HEAD_VALID), "log not empty after popping");
  TB_CHECK(bench.apb_read(MTC_LOG_PAGE) == 0, "LOG_PAGE nonzero with an empty log");

  auto counters = bench.read_counters();
  TB_CHECK(counters[MTC_CNT_META_UNCORR] == 2, "META_UNCORR %u, expected 2", counters[MTC_CNT_META_UNCORR]);
  TB_CHECK(counters[MTC_CNT_NEAR_SLVERR] == 2, "NEAR_SLVERR %u, expected 2", counters[MTC_CNT_NEAR_SLVERR]);
  uint32_t irq = bench.apb_read(MTC_IRQ_STATUS);
  uint32_t wanted = MTC_IRQ_META_UNCORR | MTC_IRQ_NEAR_SLVERR;
  TB_CHECK((irq & wanted) == wanted, "IRQ_STATUS %#x lacks %#x", irq, wanted);
  TB_CHECK(bench.top->irq_o, "irq_o low");
  bench.apb_write(MTC_IRQ_STATUS, MTC_IRQ_ALL);
  TB_CHECK(bench.apb_read(MTC_IRQ_STATUS) == 0, "IRQ_STATUS did not clear");
  TB_CHECK(!bench.top->irq_o, "irq_o high after clearing");
  bench.apb_write(MTC_COUNTER(MTC_CNT_META_UNCORR), 0);
  TB_CHECK(bench.apb_read(MTC_COUNTER(MTC_CNT_META_UNCORR)) == 0, "counter did not clear");

  // Overflow: 70 more uncorrectable pages than the log can hold
  std::vector<uint64_t> flood;
  for (uint64_t page = 2000; page < 2070; page++) {
    EntryFields bad;
    bad.state = kNear;
    bad.frame = uint32_t(bench.model.layout.frame_count);
    bench.write_entry(page, bad);
    bench.model.page(page).quarantined_since = 0;
    bench.host.push(line_read(uint8_t(page), page, 0, 1));
  }
  bench.drain();
  uint32_t overflow = bench.apb_read(MTC_LOG_OVERFLOW);
  head = bench.apb_read(MTC_LOG_HEAD);
  held = (head & MTC_LOG_HEAD_COUNT_MASK) >> MTC_LOG_HEAD_COUNT_SHIFT;
  tb_note("error_log: after 70 more errors the log holds %u entries and LOG_OVERFLOW is %u", held, overflow);
  TB_CHECK(held == 64 && overflow == 6, "expected 64 entries and an overflow of 6");
  TB_CHECK(bench.apb_read(MTC_IRQ_STATUS) & MTC_IRQ_LOG_OVERFLOW, "LOG_OVERFLOW interrupt status not raised");
  bench.apb_write(MTC_LOG_OVERFLOW, 0);
  TB_CHECK(bench.apb_read(MTC_LOG_OVERFLOW) == 0, "LOG_OVERFLOW did not clear");
  print_stats(bench, "error_log");
  bench.audit();
}

// Registers: reset values, layout writes refused while enabled, and bad commands
TOP_TEST(registers) {
  bench.clear_table();
  preload_near_range(bench, 0, 2);
  bench.reset();
  bench.run(2);
  struct Reset {
    uint32_t addr, value;
  } resets[] = {{MTC_ID, MTC_ID_VALUE}, {MTC_CTRL, 0}, {MTC_PAGE_COUNT, 0}, {MTC_BW_BYTES, MTC_BW_BYTES_RESET},
                {MTC_BW_BURST, MTC_BW_BURST_RESET}, {MTC_WRITE_WAIT_TIMEOUT, MTC_WRITE_WAIT_TIMEOUT_RESET},
                {MTC_JOB_TIMEOUT, MTC_JOB_TIMEOUT_RESET}, {MTC_RETRY_BACKSTOP, MTC_RETRY_BACKSTOP_RESET},
                {MTC_SWEEP_INTERVAL, MTC_SWEEP_INTERVAL_RESET}, {MTC_IRQ_STATUS, 0}, {MTC_LOG_HEAD, 0}};
  for (auto& reg : resets) {
    uint32_t value = bench.apb_read(reg.addr);
    TB_CHECK(value == reg.value, "register %#x resets to %#x, expected %#x", reg.addr, value, reg.value);
  }
  bench.apb_read(0x7f0, true);
  bench.apb_write(0x7f0, 1, true);
  bench.apb_write(MTC_CMD, 7, true);
  bench.start();
  bench.apb_write(MTC_PAGE_COUNT, 5, true);
  TB_CHECK(bench.apb_read(MTC_PAGE_COUNT) == bench.model.layout.page_count, "layout write while enabled took effect");
  bench.apb_write(MTC_CMD, MTC_OP_SAVE, true);
  bench.apb_write(MTC_ID, 0);
  TB_CHECK(bench.apb_read(MTC_ID) == MTC_ID_VALUE, "ID is writable");
  bench.host.push(line_read(1, 0, 0, 64));
  bench.drain();
  tb_note("registers: reset values, refused writes and PSLVERR cases as specified");
}

// The sweep demotes idle pages: compressible pages go FAR, zero pages ZERO, random pages stay NEAR
TOP_TEST(migrate_idle) {
  bench.model.layout.frame_count = 64;
  bench.clear_table();
  std::vector<uint64_t> pages;
  unsigned loaded = 0;
  for (auto& page : corpus_pages()) {
    if (loaded == 24) break;
    if (page.kind != PageClass::Elf && page.kind != PageClass::Python) continue;
    bench.preload_near(loaded, std::make_shared<PageBytes>(page.bytes));
    loaded++;
  }
  for (unsigned i = 0; i < 4; i++) bench.preload_near(loaded++, std::make_shared<PageBytes>());
  for (unsigned i = 0; i < 4; i++) bench.preload_near(loaded++, random_page(bench.rng));
  bench.model.layout.page_count = 64;
  bench.start(true);
  bench.apb_write(MTC_LOW_WATERMARK, 64);
  bench.apb_write(MTC_HIGH_WATERMARK, 64);
  bench.apb_write(MTC_SWEEP_INTERVAL, 4);
  bench.apb_write(MTC_BW_BYTES, 0x10000);
  bench.apb_write(MTC_BW_BURST, 0x10000);
  bench.run(unsigned(bench.args.num("cycles", 45000)));
  bench.enable(true, false);
  bench.run(5000);
  auto counters = bench.read_counters();
  tb_note("migrate_idle: DEMOTION %u ZERO_PAGE %u INCOMPRESSIBLE %u EMPTY_RING %u, %llu far writes, FREE_FRAMES %u",
          counters[MTC_CNT_DEMOTION], counters[MTC_CNT_ZERO_PAGE], counters[MTC_CNT_INCOMPRESSIBLE],
          counters[MTC_CNT_EMPTY_RING], (unsigned long long)bench.far.stats.writes, bench.apb_read(MTC_FREE_FRAMES));
  TB_CHECK(counters[MTC_CNT_DEMOTION] > 0 && counters[MTC_CNT_ZERO_PAGE] > 0 && counters[MTC_CNT_INCOMPRESSIBLE] > 0,
           "the sweep did not demote every kind of page");

  // Every stream written to the far tier decodes with liblz4 to the page, and reads come back right
  bench.audit();
  for (uint64_t page = 0; page < loaded; page++) bench.host.push(line_read(uint8_t(page), page, 0, 64));
  bench.drain();
  print_stats(bench, "migrate_idle");
}
