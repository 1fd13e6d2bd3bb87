#include <algorithm>
#include <map>
#include <set>

#include "Vmtc_top.h"
#include "mtc_regs.h"
#include "races.h"

namespace {

constexpr unsigned kMigrateSource = 3;
constexpr uint64_t kStreamBound = 1200;

bool is_frame_read(uint8_t id) { return (id >> 6) == kMigrateSource && ((id >> 4) & 3) == 1; }

std::vector<std::shared_ptr<PageBytes>> small_corpus_pages(unsigned count) {
  std::vector<std::shared_ptr<PageBytes>> pages;
  for (auto& page : corpus_pages()) {
    if (page.kind != PageClass::Elf && page.kind != PageClass::Python) continue;
    auto bytes = std::make_shared<PageBytes>(page.bytes);
    int length = lz4_length(*bytes);
    if (length > 0 && length <= 2400) pages.push_back(bytes);
    if (pages.size() == count) break;
  }
  TB_CHECK(pages.size() == count, "corpus has only %zu pages under 2,400 stored bytes", pages.size());
  return pages;
}

// Demotion frame reads by page, in grant order
struct FrameReadLog {
  std::map<uint64_t, uint64_t> page_of_frame;
  std::vector<std::pair<uint64_t, uint64_t>> order;

  void attach(Bench& bench) {
    const Layout& l = bench.model.layout;
    bench.near.on_ar = [this, &bench, &l](uint8_t id, uint64_t addr, unsigned) {
      if (!is_frame_read(id) || addr < l.frame_base || addr >= l.frame_addr(l.frame_count) || addr % 4096) return;
      auto found = page_of_frame.find((addr - l.frame_base) / 4096);
      order.push_back({found == page_of_frame.end() ? ~0ULL : found->second, bench.cycle});
    };
  }
};

uint32_t demotion_outcomes(Bench& bench) {
  return read_counter(bench, MTC_CNT_DEMOTION) + read_counter(bench, MTC_CNT_INCOMPRESSIBLE) +
         read_counter(bench, MTC_CNT_ABORT) + read_counter(bench, MTC_CNT_EMPTY_RING) +
         read_counter(bench, MTC_CNT_ZERO_PAGE);
}

TableView flushed_table(Bench& bench) {
  uint32_t status = bench.command(MTC_OP_FLUSH);
  TB_CHECK(!(status & MTC_CMD_STATUS_ERROR), "FLUSH ended with an error (CMD_STATUS %#x)", status);
  return read_table(bench);
}

void wait_done(Bench& bench, const HostTxnPtr& txn, uint64_t limit) {
  uint64_t start = bench.cycle;
  while (!txn->done && bench.cycle - start < limit) bench.run(10);
}

}  // namespace

// Demotions that gave up their far burst keep their job slots while far AWREADY is low. One slot must stay free
// for demand jobs, so a far read and a zero fill still finish during the stall.
TOP_TEST(review4_demand_slot_far_stall) {
  Layout& l = bench.model.layout;
  l.page_count = 256;
  l.frame_count = 64;
  bench.clear_table();
  const uint64_t near_pages = 12;
  FrameReadLog reads;
  auto contents = small_corpus_pages(unsigned(near_pages));
  for (uint64_t page = 0; page < near_pages; page++) reads.page_of_frame[bench.preload_near(page, contents[page])] = page;
  const uint64_t far_first = 64, zero_first = 128;
  const std::vector<uint64_t> checkpoints = {1000, 3000, 5000, 7000, 9000};
  auto far_pages = far_contents(unsigned(checkpoints.size()));
  for (unsigned i = 0; i < checkpoints.size(); i++) bench.preload_far(far_first + i, far_pages[i]);
  bench.start();
  reads.attach(bench);
  const uint32_t timeout = uint32_t(bench.args.num("timeout", 1500));
  const uint64_t hold = bench.args.num("stall", 12000);
  const uint64_t demand_limit = bench.args.num("demand_limit", 2500);
  bench.apb_write(MTC_JOB_TIMEOUT, timeout);
  set_policy(bench, uint32_t(l.frame_count + 1), uint32_t(l.frame_count + 1), 0, 0x100000, 0x100000);
  bench.enable(true, true);
  bench.run_until([&] { return !reads.order.empty(); }, 20000, "the first demotion frame read");
  bench.far.hold_aw = true;
  const uint64_t hold_start = bench.cycle;
  bench.watchdog_cycles = hold + 20000;

  // One far read and one zero fill at each checkpoint of the stall
  std::string text;
  std::vector<std::pair<uint64_t, uint64_t>> stuck;
  for (unsigned i = 0; i < checkpoints.size(); i++) {
    if (bench.cycle < hold_start + checkpoints[i]) bench.run(hold_start + checkpoints[i] - bench.cycle);
    auto read = line_read(uint8_t(i), far_first + i, 0, 64);
    auto write = line_write(bench.rng, uint8_t(8 + i), zero_first + i, 3, 1);
    bench.host.push(read);
    bench.host.push(write);
    uint64_t pushed = bench.cycle;
    uint64_t limit = std::min(demand_limit, hold_start + hold - 100 - bench.cycle);
    while (!(read->done && write->done) && bench.cycle - pushed < limit) bench.run(10);
    uint32_t timeouts = read_counter(bench, MTC_CNT_JOB_TIMEOUT);
    text += " [" + std::to_string(checkpoints[i]) + ": read " +
            (read->done ? std::to_string(read->done_cycle - pushed) : std::string("open")) + ", write " +
            (write->done ? std::to_string(write->done_cycle - pushed) : std::string("open")) + ", timeouts " +
            std::to_string(timeouts) + "]";
    if (!read->done || !write->done) {
      stuck.push_back({checkpoints[i], timeouts});
      break;
    }
  }
  std::string order;
  for (auto& item : reads.order)
    order += " " + std::to_string(item.first) + "@" + std::to_string((long long)item.second - (long long)hold_start);
  tb_note("review4_demand_slot_far_stall: JOB_TIMEOUT %u, far AWREADY low for %llu cycles; demand requests by "
          "checkpoint:%s",
          timeout, (unsigned long long)hold, text.c_str());
  tb_note("review4_demand_slot_far_stall: demotion frame reads (page@cycle after the hold began):%s", order.c_str());
  TB_CHECK(stuck.empty(), "a far read and a zero fill issued %llu cycles into the far AW stall did not finish within "
           "%llu cycles, with %u demotions timed out, so no job slot was left for demand jobs",
           stuck.empty() ? 0ULL : (unsigned long long)stuck[0].first, (unsigned long long)demand_limit,
           stuck.empty() ? 0u : stuck[0].second);

  // Far AW back, everything settles
  if (bench.cycle < hold_start + hold) bench.run(hold_start + hold - bench.cycle);
  bench.far.hold_aw = false;
  bench.run(8000);
  quiesce(bench);
  bench.drain();
  std::set<unsigned> allowed = {MTC_ERR_JOB_TIMEOUT};
  expect_log_codes(bench, "review4_demand_slot_far_stall", allowed);
  auto counters = bench.read_counters();
  TB_CHECK(counters[MTC_CNT_RETIRED] == 0 && counters[MTC_CNT_ALLOC_FAULT] == 0, "RETIRED %u ALLOC_FAULT %u",
           counters[MTC_CNT_RETIRED], counters[MTC_CNT_ALLOC_FAULT]);
  bench.near.on_ar = nullptr;
  bench.audit();
  for (uint64_t page = 0; page < near_pages; page++) bench.host.push(line_read(uint8_t(page & 15), page, 0, 64));
  for (unsigned i = 0; i < checkpoints.size(); i++) bench.host.push(line_read(uint8_t(i), far_first + i, 0, 64));
  bench.drain(200000);
  bench.audit();
  print_stats(bench, "review4_demand_slot_far_stall");
}

// Four write promotions time out and hold every lock entry. A write to a ZERO page waits for any unlock, and the
// failed unlock of another page must wake it to replay, not answer it SLVERR.
TOP_TEST(review4_failed_unlock_other_page) {
  Layout& l = bench.model.layout;
  l.page_count = 256;
  l.frame_count = 32;
  bench.clear_table();
  preload_near_range(bench, 0, 4);
  const uint64_t far_first = 64, zero_page = 200;
  auto contents = far_contents(4);
  for (unsigned i = 0; i < 4; i++) bench.preload_far(far_first + i, contents[i]);
  const unsigned far_latency = unsigned(bench.args.num("far_latency", 800));
  const uint32_t timeout = uint32_t(bench.args.num("timeout", 300));
  bench.far.config.latency_min = bench.far.config.latency_max = far_latency;
  bench.far.config.ready_percent = 100;
  bench.start();
  bench.host.config.bready_percent = 100;
  bench.apb_write(MTC_JOB_TIMEOUT, timeout);

  std::vector<HostTxnPtr> promotions;
  for (unsigned i = 0; i < 4; i++) {
    auto& info = bench.model.page(far_first + i);
    info.may_error = true;
    info.quarantine_on_error = false;
    promotions.push_back(line_write(bench.rng, uint8_t(i), far_first + i, 5, 1));
    bench.host.push(promotions.back());
  }
  bench.run(bench.args.num("zero_delay", 100));
  auto zero_write = line_write(bench.rng, 9, zero_page, 0, 1);
  bench.host.push(zero_write);
  const uint64_t pushed = bench.cycle;

  // First watchdog report, polled
  uint64_t first_timeout = 0;
  const uint64_t bound = 4 * (uint64_t(timeout) + far_latency + kStreamBound);
  bench.watchdog_cycles = 2 * bound;
  while (!zero_write->done && bench.cycle - pushed < bound) {
    bench.run(10);
    if (!first_timeout && read_counter(bench, MTC_CNT_JOB_TIMEOUT)) first_timeout = bench.cycle;
  }
  for (auto& write : promotions) wait_done(bench, write, bound);
  auto counters = bench.read_counters();
  std::string answers;
  for (auto& write : promotions)
    answers += write->done ? (write->bresp == kOkay ? " OKAY" : " SLVERR") : " open";
  tb_note("review4_failed_unlock_other_page: JOB_TIMEOUT %u, far latency %u: ZERO page write %s %llu cycles after "
          "it was issued, first timeout seen %lld cycles after it, write promotions answered%s, JOB_TIMEOUT %u",
          timeout, far_latency,
          zero_write->done ? (zero_write->bresp == kOkay ? "OKAY" : "SLVERR") : "not answered",
          (unsigned long long)((zero_write->done ? zero_write->done_cycle : bench.cycle) - pushed),
          first_timeout ? (long long)(first_timeout - pushed) : -1LL, answers.c_str(), counters[MTC_CNT_JOB_TIMEOUT]);
  TB_CHECK(zero_write->done && zero_write->bresp == kOkay, "the write to ZERO page %llu was not answered OKAY",
           (unsigned long long)zero_page);
  TB_CHECK(first_timeout && zero_write->done_cycle + 50 >= first_timeout, "the write to the ZERO page finished "
           "before any promotion timed out, so it never waited for an unlock and the case was not reached");
  for (auto& write : promotions) TB_CHECK(write->done, "a write to a FAR page whose promotion timed out has no B");

  // Normal bound and latency, every page reads back
  bench.apb_write(MTC_JOB_TIMEOUT, MTC_JOB_TIMEOUT_RESET);
  bench.far.config.latency_min = bench.far.config.latency_max = 60;
  for (unsigned i = 0; i < 4; i++) bench.model.page(far_first + i).may_error = false;
  for (unsigned i = 0; i < 4; i++) bench.host.push(line_read(uint8_t(i), far_first + i, 0, 64));
  bench.host.push(line_read(9, zero_page, 0, 64));
  bench.drain(100000);
  expect_log_codes(bench, "review4_failed_unlock_other_page", {MTC_ERR_JOB_TIMEOUT});
  print_stats(bench, "review4_failed_unlock_other_page");
  bench.audit();
}

// INIT after traffic has left dirty entries in every way of the low sets. Nothing cached before the INIT may
// come back, neither to back-to-back lookups of neighbouring sets nor to the flush.
TOP_TEST(review4_init_after_traffic) {
  Layout& l = bench.model.layout;
  l.page_count = 4096;
  l.frame_count = 1024;
  bench.clear_table();
  bench.start();
  bench.host.config.valid_percent = 100;
  bench.host.config.rready_percent = 100;
  bench.host.config.bready_percent = 100;

  // Zero fills in two ways of sets 0 to 127, and clean ZERO entries in a third
  const uint64_t span = bench.args.num("span", 128);
  for (uint64_t page = 0; page < span; page++) {
    bench.host.push(line_write(bench.rng, uint8_t(page & 15), page, unsigned(page % 64), 1));
    bench.host.push(line_write(bench.rng, uint8_t(page & 15), 1024 + page, unsigned((page + 7) % 64), 1));
    bench.host.push(line_read(uint8_t(page & 15), 2048 + page, 0, 1));
  }
  bench.drain(400000);

  bench.enable(false);
  uint32_t status = bench.command(MTC_OP_INIT, 0, 400000);
  TB_CHECK(!(status & MTC_CMD_STATUS_ERROR), "INIT ended with an error (CMD_STATUS %#x)", status);
  bench.model.forget_history();

  // A flush before any lookup must find nothing dirty
  status = bench.command(MTC_OP_FLUSH);
  TB_CHECK(!(status & MTC_CMD_STATUS_ERROR), "FLUSH after INIT ended with an error (CMD_STATUS %#x)", status);
  for (uint64_t page = 0; page < l.page_count; page++) {
    Entry128 raw = bench.read_raw_entry(page);
    TB_CHECK(raw.lo == 0 && raw.hi == 0, "page %llu has a nonzero table entry after INIT and FLUSH",
             (unsigned long long)page);
  }
  bench.enable(true);
  bench.run(20);

  // Neighbouring sets of one flag word, back to back, in each of the written ways
  for (uint64_t base : {uint64_t(0), uint64_t(1024), uint64_t(8), uint64_t(1032)})
    for (uint64_t page = base; page < base + 8; page++) bench.host.push(line_read(uint8_t(page & 15), page, 0, 64));
  bench.drain();
  for (uint64_t page = 16; page < 24; page++) {
    bench.host.push(line_write(bench.rng, uint8_t(page & 15), page, unsigned(page), 2));
    bench.host.push(line_read(uint8_t(page & 15), page + 1, 0, 4));
  }
  bench.drain();

  // Flush and compare the whole table, then read every page touched before the INIT
  bench.audit();
  for (uint64_t page = 0; page < span; page++) {
    bench.host.push(line_read(uint8_t(page & 15), page, unsigned(page % 64), 1));
    bench.host.push(line_read(uint8_t(page & 15), 1024 + page, unsigned((page + 7) % 64), 1));
  }
  bench.drain(200000);
  bench.audit();
  auto counters = bench.read_counters();
  TB_CHECK(counters[MTC_CNT_META_UNCORR] == 0 && counters[MTC_CNT_ALLOC_FAULT] == 0, "META_UNCORR %u ALLOC_FAULT %u",
           counters[MTC_CNT_META_UNCORR], counters[MTC_CNT_ALLOC_FAULT]);
  print_stats(bench, "review4_init_after_traffic");
}

// Zero and incompressible pages, whose pages end in a late abort, on the compressor while a compressible page's
// result waits for far AWREADY in the other output half
TOP_TEST(review4_late_abort_held_result) {
  Layout& l = bench.model.layout;
  l.page_count = 128;
  l.frame_count = 64;
  bench.clear_table();
  auto packable = small_corpus_pages(4);
  std::vector<std::shared_ptr<PageBytes>> contents = {packable[0], std::make_shared<PageBytes>(),
                                                      headed_page(bench.rng, 4096), packable[1],
                                                      std::make_shared<PageBytes>(), headed_page(bench.rng, 4096),
                                                      packable[2], packable[3]};
  FrameReadLog reads;
  for (uint64_t page = 0; page < contents.size(); page++)
    reads.page_of_frame[bench.preload_near(page, contents[page])] = page;
  bench.start();
  reads.attach(bench);

  // With +timeout the demotion in front gives up its far burst, and the pages behind it must still end
  const uint32_t timeout = uint32_t(bench.args.num("timeout", 0));
  if (timeout) bench.apb_write(MTC_JOB_TIMEOUT, timeout);
  set_policy(bench, uint32_t(l.frame_count + 1), uint32_t(l.frame_count + 1), 0, 0x100000, 0x100000);
  bench.enable(true, true);
  bench.run_until([&] { return !reads.order.empty(); }, 20000, "the first demotion frame read");
  bench.far.hold_aw = true;
  const uint64_t hold_start = bench.cycle;
  bench.watchdog_cycles = bench.args.num("stall", 3000) + 40000;
  bench.run(bench.args.num("stall", 3000));
  uint32_t committed_held = read_counter(bench, MTC_CNT_DEMOTION);
  uint32_t outcomes_held = demotion_outcomes(bench);
  size_t reads_held = reads.order.size();
  bench.far.hold_aw = false;
  bench.run_until([&] { return demotion_outcomes(bench) >= contents.size(); }, 40000,
                  "every page to reach a demotion outcome");
  quiesce(bench);

  std::string order;
  for (auto& item : reads.order)
    order += " " + std::to_string(item.first) + "@" + std::to_string((long long)item.second - (long long)hold_start);
  auto counters = bench.read_counters();
  tb_note("review4_late_abort_held_result: while far AW was held %zu frame reads, %u outcomes, DEMOTION %u; at the "
          "end DEMOTION %u ZERO_PAGE %u INCOMPRESSIBLE %u ABORT %u EMPTY_RING %u; frame reads:%s",
          reads_held, outcomes_held, committed_held, counters[MTC_CNT_DEMOTION], counters[MTC_CNT_ZERO_PAGE],
          counters[MTC_CNT_INCOMPRESSIBLE], counters[MTC_CNT_ABORT], counters[MTC_CNT_EMPTY_RING], order.c_str());
  TB_CHECK(committed_held == 0, "%u demotions committed while far AWREADY was low", committed_held);
  bool met = false, held = false;
  for (auto& item : reads.order) {
    if (item.second >= hold_start + bench.args.num("stall", 3000)) break;
    bool aborting = item.first == 1 || item.first == 2 || item.first == 4 || item.first == 5;
    met |= held && aborting;
    held |= !aborting;
  }
  TB_CHECK(met, "no zero or incompressible page was read while a compressible result waited, so the late abort did "
           "not meet a held result");
  TB_CHECK(counters[MTC_CNT_DEMOTION] == 4 && counters[MTC_CNT_ZERO_PAGE] == 2 &&
               counters[MTC_CNT_INCOMPRESSIBLE] == 2 && counters[MTC_CNT_ABORT] == 0 &&
               counters[MTC_CNT_EMPTY_RING] == 0,
           "outcomes DEMOTION %u ZERO_PAGE %u INCOMPRESSIBLE %u ABORT %u EMPTY_RING %u, expected 4, 2, 2, 0, 0",
           counters[MTC_CNT_DEMOTION], counters[MTC_CNT_ZERO_PAGE], counters[MTC_CNT_INCOMPRESSIBLE],
           counters[MTC_CNT_ABORT], counters[MTC_CNT_EMPTY_RING]);
  if (timeout) {
    TB_CHECK(outcomes_held >= 2, "only %u demotions ended while far AWREADY was low, although the demotion in front "
             "gave up its burst and zero and random pages need no far write",
             outcomes_held);
    expect_log_codes(bench, "review4_late_abort_held_result", {MTC_ERR_JOB_TIMEOUT});
  } else {
    expect_log_codes(bench, "review4_late_abort_held_result", {});
  }
  uint32_t flush = bench.command(MTC_OP_FLUSH);
  TB_CHECK(!(flush & MTC_CMD_STATUS_ERROR), "FLUSH ended with an error (CMD_STATUS %#x)", flush);
  TableView table = read_table(bench);
  const unsigned expected_state[8] = {kFar, kZero, kNear, kFar, kZero, kNear, kFar, kFar};
  for (uint64_t page = 0; page < contents.size(); page++) {
    const EntryFields& entry = table.entries.at(page);
    bool incompressible = expected_state[page] == kNear;
    TB_CHECK(entry.state == expected_state[page] && (entry.state != kNear || entry.incompressible == incompressible),
             "page %llu is %s (incompressible %d), expected %s", (unsigned long long)page, state_name(entry.state),
             int(entry.incompressible), state_name(expected_state[page]));
  }
  bench.near.on_ar = nullptr;
  bench.audit(false);
  for (uint64_t page = 0; page < contents.size(); page++)
    bench.host.push(line_read(uint8_t(page & 15), page, 0, 64));
  bench.drain(200000);
  bench.audit();
  print_stats(bench, "review4_late_abort_held_result");
}

// A read, write or second write of one line issued 0 to 95 cycles after the first access to it, so that the
// hazard clears before, in and after the cycle the second transaction is accepted
TOP_TEST(review4_hazard_release_sweep) {
  Layout& l = bench.model.layout;
  l.page_count = 256;
  l.frame_count = 128;
  bench.clear_table();
  const unsigned pages = 96;
  preload_near_range(bench, 0, pages);
  bench.near.config.latency_min = bench.near.config.latency_max = unsigned(bench.args.num("near_latency", 40));
  bench.near.config.ready_percent = 100;
  bench.start();
  bench.host.config.valid_percent = 100;
  bench.host.config.rready_percent = 100;
  bench.host.config.bready_percent = 100;

  // Warm the metadata so that both lookups hit
  for (unsigned page = 0; page < pages; page++) bench.host.push(line_read(uint8_t(page & 15), page, 63, 1));
  bench.drain();

  unsigned pairs = 0;
  for (unsigned kind = 0; kind < 3; kind++) {
    for (unsigned delay = 0; delay < pages; delay++) {
      uint64_t page = delay;
      unsigned line = (delay * 7 + kind * 13) % 63;
      HostTxnPtr first = kind == 1 ? line_read(1, page, line, 1) : line_write(bench.rng, 1, page, line, 1);
      HostTxnPtr second = kind == 0 ? line_read(2, page, line, 1) : line_write(bench.rng, 2, page, line, 1);
      bench.host.push(first);
      bench.run(delay);
      bench.host.push(second);
      bench.drain();
      TB_CHECK(first->done && second->done, "pair %u of kind %u did not finish", delay, kind);
      pairs++;
    }
  }
  tb_note("review4_hazard_release_sweep: %u pairs of write-read, read-write and write-write on one line", pairs);
  bench.audit();
  print_stats(bench, "review4_hazard_release_sweep");
}

// Every near area across a 4 GiB boundary and the class regions at the top of the far tier, so that the entry,
// frame, ring and bitmap address adders carry into the high address bits
TOP_TEST(review4_high_layout) {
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
  for (unsigned i = 0; i < count; i++) {
    bench.host.push(random_txn(bench.rng, pages[bench.rng.below(unsigned(pages.size()))], options));
    if (i % 50 == 49) {
      bench.drain(400000);
      bench.run(bench.rng.below(3000));
    }
  }
  bench.drain(400000);
  quiesce(bench, 20000);
  auto counters = bench.read_counters();
  tb_note("review4_high_layout: DEMOTION %u PROMOTION %u ZERO_PAGE %u INCOMPRESSIBLE %u ABORT %u EMPTY_RING %u, "
          "far writes %llu",
          counters[MTC_CNT_DEMOTION], counters[MTC_CNT_PROMOTION], counters[MTC_CNT_ZERO_PAGE],
          counters[MTC_CNT_INCOMPRESSIBLE], counters[MTC_CNT_ABORT], counters[MTC_CNT_EMPTY_RING],
          (unsigned long long)bench.far.stats.writes);
  TB_CHECK(counters[MTC_CNT_DEMOTION] > 0 && counters[MTC_CNT_PROMOTION] > 0, "DEMOTION %u PROMOTION %u, the run "
           "did not move pages both ways",
           counters[MTC_CNT_DEMOTION], counters[MTC_CNT_PROMOTION]);
  expect_log_codes(bench, "review4_high_layout", {});
  bench.audit();

  // Allocator areas against the table
  uint32_t status = bench.command(MTC_OP_FLUSH);
  TB_CHECK(!(status & MTC_CMD_STATUS_ERROR), "FLUSH ended with an error (CMD_STATUS %#x)", status);
  TableView table = read_table(bench);
  bench.enable(false);
  bench.run(3000);
  status = bench.command(MTC_OP_SAVE);
  TB_CHECK(!(status & MTC_CMD_STATUS_ERROR), "SAVE ended with an error (CMD_STATUS %#x)", status);
  RingReport report = audit_allocator(bench, table);
  for (unsigned c = 0; c < 8; c++)
    TB_CHECK(report.lost[c] == 0, "%u slots of class %u are neither owned nor free", report.lost[c], c);
  print_stats(bench, "review4_high_layout");
}

// Planned reset cases: eight NEAR pages that all want to be demoted and sixteen ZERO pages for the zero fills
// after the restore. The run stops at the first demotion frame read, while that demotion holds the compressor.
constexpr uint64_t kResetNearPages = 8, kResetZeroFirst = 64, kResetZeroPages = 16;

void start_demotions(Bench& bench) {
  Layout& l = bench.model.layout;
  l.page_count = 128;
  l.frame_count = 32;
  bench.clear_table();
  auto contents = small_corpus_pages(unsigned(kResetNearPages));
  FrameReadLog reads;
  for (uint64_t page = 0; page < kResetNearPages; page++)
    reads.page_of_frame[bench.preload_near(page, contents[page])] = page;
  for (uint64_t page = kResetZeroFirst; page < kResetZeroFirst + kResetZeroPages; page++) bench.preload_zero(page);
  bench.start();
  reads.attach(bench);
  set_policy(bench, uint32_t(l.frame_count + 1), uint32_t(l.frame_count + 1), 0, 0x100000, 0x100000);
  bench.enable(true, true);
  bench.run_until([&] { return !reads.order.empty(); }, 20000, "the first demotion frame read");
  bench.near.on_ar = nullptr;
}

bool save_refused(uint32_t status) {
  return (status & MTC_CMD_STATUS_ERROR) &&
         ((status & MTC_CMD_STATUS_META_MASK) >> MTC_CMD_STATUS_META_SHIFT) == MTC_CMD_STATUS_META_RETRY;
}

void wait_jobs_idle(Bench& bench, uint64_t limit) {
  bench.run_until([&] { return !(bench.apb_read(MTC_STATUS) & MTC_STATUS_JOBS_BUSY); }, limit,
                  "STATUS.JOBS_BUSY to clear");
}

// After an accepted SAVE every frame and far slot is held by a page of the flushed table or sits in its ring, and
// FREE_FRAMES counts exactly the frames no page holds. Returns FREE_FRAMES.
uint32_t check_saved_allocator(Bench& bench, const char* name) {
  TableView table = read_table(bench);
  RingReport report = audit_allocator(bench, table);
  for (unsigned c = 0; c < 8; c++)
    TB_CHECK(report.lost[c] == 0, "%s: %u slots of class %u are neither owned nor free", name, report.lost[c], c);
  uint32_t free_frames = bench.apb_read(MTC_FREE_FRAMES);
  uint64_t held = table.slot_owner[0].size();
  TB_CHECK(free_frames == bench.model.layout.frame_count - held, "%s: FREE_FRAMES %u with %llu of %llu frames held",
           name, free_frames, (unsigned long long)held, (unsigned long long)bench.model.layout.frame_count);
  tb_note("%s: saved with %u NEAR and %u FAR pages, FREE_FRAMES %u", name, table.states[kNear], table.states[kFar],
          free_frames);
  return free_frames;
}

// Reset, RESTORE, then every page reads back, zero fills take the free frames, and every page reads back again
void restore_and_read_back(Bench& bench, const char* name, uint32_t free_saved) {
  bench.reset();
  bench.run(2);
  bench.program_layout();
  uint32_t status = bench.command(MTC_OP_RESTORE);
  TB_CHECK(!(status & MTC_CMD_STATUS_ERROR), "%s: RESTORE ended with an error (CMD_STATUS %#x)", name, status);
  bench.enable(true);
  bench.run(100);
  std::string states;
  for (uint64_t page = 0; page < kResetNearPages; page++) {
    EntryFields entry = unpack_fields(bench.read_raw_entry(page));
    states += " " + std::to_string(page) + ":" + state_name(entry.state);
    if (entry.state == kNear) states += "@" + std::to_string(entry.frame);
  }
  uint32_t free_restored = bench.apb_read(MTC_FREE_FRAMES);
  tb_note("%s: table after the restore:%s, FREE_FRAMES %u", name, states.c_str(), free_restored);
  TB_CHECK(free_restored == free_saved, "%s: FREE_FRAMES %u after the restore, %u at the save", name, free_restored,
           free_saved);

  for (uint64_t page = 0; page < kResetNearPages; page++) bench.host.push(line_read(uint8_t(page), page, 0, 64));
  bench.drain(200000);
  for (uint64_t page = kResetZeroFirst; page < kResetZeroFirst + kResetZeroPages; page++)
    bench.host.push(line_write(bench.rng, uint8_t(page & 15), page, 0, 64));
  bench.drain(200000);
  for (uint64_t page = 0; page < kResetNearPages; page++) bench.host.push(line_read(uint8_t(page), page, 0, 64));
  bench.drain(200000);
  expect_log_codes(bench, name, {});
  bench.audit();
  print_stats(bench, name);
}

// The older planned reset order: FLUSH with the block enabled, ENABLE cleared, the jobs in flight left to finish,
// SAVE. A demotion holds the compressor when the FLUSH starts, so it commits after the flush has passed its set, and
// the SAVE must be refused. Software then flushes again and the second SAVE is accepted.
TOP_TEST(review4_planned_reset_in_flight) {
  const char* name = "review4_planned_reset_in_flight";
  start_demotions(bench);
  bench.run(bench.args.num("flush_delay", 0));

  uint32_t committed_at_flush = read_counter(bench, MTC_CNT_DEMOTION);
  uint32_t status = bench.command(MTC_OP_FLUSH);
  TB_CHECK(!(status & MTC_CMD_STATUS_ERROR), "FLUSH ended with an error (CMD_STATUS %#x)", status);
  uint32_t committed_after_flush = read_counter(bench, MTC_CNT_DEMOTION);
  bench.enable(false);
  bench.run(8000);
  uint32_t committed_at_save = read_counter(bench, MTC_CNT_DEMOTION);
  bool busy_at_save = bench.apb_read(MTC_STATUS) & MTC_STATUS_JOBS_BUSY;
  status = bench.command(MTC_OP_SAVE);
  tb_note("%s: DEMOTION %u at the FLUSH, %u when it ended, %u at the SAVE, JOBS_BUSY %d, CMD_STATUS %#x", name,
          committed_at_flush, committed_after_flush, committed_at_save, int(busy_at_save), status);
  TB_CHECK(!busy_at_save, "a job was still in flight at the SAVE, so the refusal would not show the flush rule");
  TB_CHECK(committed_at_save > committed_at_flush, "no demotion committed after the FLUSH started, so the case was "
           "not reached");
  TB_CHECK(save_refused(status), "SAVE after entries were dirtied behind the FLUSH was not refused (CMD_STATUS %#x)",
           status);

  // Retry after another flush
  status = bench.command(MTC_OP_FLUSH);
  TB_CHECK(!(status & MTC_CMD_STATUS_ERROR), "second FLUSH ended with an error (CMD_STATUS %#x)", status);
  status = bench.command(MTC_OP_SAVE);
  TB_CHECK(!(status & MTC_CMD_STATUS_ERROR), "SAVE after the second FLUSH ended with an error (CMD_STATUS %#x)",
           status);
  uint32_t free_saved = check_saved_allocator(bench, name);
  restore_and_read_back(bench, name, free_saved);
}

// The documented order under the same traffic: ENABLE cleared while the demotion runs, STATUS.JOBS_BUSY polled
// until it clears, FLUSH, SAVE. The first SAVE must be accepted.
TOP_TEST(review4_planned_reset_documented) {
  const char* name = "review4_planned_reset_documented";
  start_demotions(bench);

  uint32_t committed_at_disable = read_counter(bench, MTC_CNT_DEMOTION);
  bench.enable(false);
  bool busy_at_disable = bench.apb_read(MTC_STATUS) & MTC_STATUS_JOBS_BUSY;
  TB_CHECK(busy_at_disable, "no job in flight when ENABLE was cleared, so the case was not reached");
  wait_jobs_idle(bench, 200000);
  uint32_t committed_idle = read_counter(bench, MTC_CNT_DEMOTION);
  uint32_t status = bench.command(MTC_OP_FLUSH);
  TB_CHECK(!(status & MTC_CMD_STATUS_ERROR), "FLUSH ended with an error (CMD_STATUS %#x)", status);
  status = bench.command(MTC_OP_SAVE);
  tb_note("%s: DEMOTION %u when ENABLE was cleared, %u once the jobs were idle, SAVE CMD_STATUS %#x", name,
          committed_at_disable, committed_idle, status);
  TB_CHECK(committed_idle > committed_at_disable, "no demotion committed after ENABLE was cleared");
  TB_CHECK(!(status & MTC_CMD_STATUS_ERROR), "SAVE in the documented order ended with an error (CMD_STATUS %#x)",
           status);
  uint32_t free_saved = check_saved_allocator(bench, name);
  restore_and_read_back(bench, name, free_saved);
}

// SAVE written right after ENABLE is cleared, while the demotion still holds the compressor, must be refused. The
// documented order then completes the planned reset.
TOP_TEST(review4_save_job_in_flight) {
  const char* name = "review4_save_job_in_flight";
  start_demotions(bench);

  bench.enable(false);
  uint32_t committed_at_save = read_counter(bench, MTC_CNT_DEMOTION);
  bool busy_at_save = bench.apb_read(MTC_STATUS) & MTC_STATUS_JOBS_BUSY;
  uint32_t status = bench.command(MTC_OP_SAVE);
  tb_note("%s: DEMOTION %u at the SAVE, JOBS_BUSY %d, CMD_STATUS %#x", name, committed_at_save, int(busy_at_save),
          status);
  TB_CHECK(busy_at_save, "no job in flight at the SAVE, so the case was not reached");
  TB_CHECK(save_refused(status), "SAVE with a job in flight was not refused (CMD_STATUS %#x)", status);

  wait_jobs_idle(bench, 200000);
  status = bench.command(MTC_OP_FLUSH);
  TB_CHECK(!(status & MTC_CMD_STATUS_ERROR), "FLUSH ended with an error (CMD_STATUS %#x)", status);
  status = bench.command(MTC_OP_SAVE);
  TB_CHECK(!(status & MTC_CMD_STATUS_ERROR), "SAVE once idle and flushed ended with an error (CMD_STATUS %#x)",
           status);
  uint32_t free_saved = check_saved_allocator(bench, name);
  restore_and_read_back(bench, name, free_saved);
}

// Zero fills and RELEASE commands of one class in the same cycles, so that frames move between the prefetch, the
// ring and the bump pointer while refills run
TOP_TEST(review4_prefetch_churn) {
  Layout& l = bench.model.layout;
  l.page_count = 256;
  l.frame_count = 48;
  bench.clear_table();
  const uint64_t zero_first = 64;
  std::set<uint64_t> near_set, zero_set;
  for (uint64_t page = 0; page < 36; page++) {
    bench.preload_near(page, random_page(bench.rng));
    near_set.insert(page);
  }
  for (uint64_t page = zero_first; page < zero_first + 64; page++) {
    bench.preload_zero(page);
    zero_set.insert(page);
  }
  bench.start();
  const unsigned rounds = unsigned(bench.args.num("rounds", 8));
  unsigned releases = 0, fills = 0;
  for (unsigned round = 0; round < rounds; round++) {
    // Writes to ZERO pages first, then releases while their zero fills run
    unsigned writes = bench.rng.range(4, 14);
    unsigned frees = bench.rng.range(4, 14);
    std::vector<uint64_t> writes_to(zero_set.begin(), zero_set.end());
    std::vector<uint64_t> frees_of(near_set.begin(), near_set.end());
    for (size_t i = writes_to.size(); i > 1; i--) std::swap(writes_to[i - 1], writes_to[bench.rng.below(unsigned(i))]);
    for (size_t i = frees_of.size(); i > 1; i--) std::swap(frees_of[i - 1], frees_of[bench.rng.below(unsigned(i))]);
    uint32_t free_frames = bench.apb_read(MTC_FREE_FRAMES);
    writes = std::min<unsigned>({writes, unsigned(writes_to.size()), free_frames});
    frees = std::min<unsigned>(frees, unsigned(frees_of.size()));
    for (unsigned i = 0; i < writes; i++) {
      bench.host.push(line_write(bench.rng, uint8_t(i & 15), writes_to[i], i % 64, 1));
      zero_set.erase(writes_to[i]);
      near_set.insert(writes_to[i]);
    }
    bench.run(bench.rng.below(40));
    for (unsigned i = 0; i < frees; i++) {
      uint32_t status = bench.command(MTC_OP_RELEASE, frees_of[i]);
      TB_CHECK(!(status & MTC_CMD_STATUS_ERROR), "RELEASE of page %llu failed (CMD_STATUS %#x)",
               (unsigned long long)frees_of[i], status);
      bench.model.release(frees_of[i], bench.cycle);
      near_set.erase(frees_of[i]);
      zero_set.insert(frees_of[i]);
    }
    releases += frees;
    fills += writes;
    bench.drain();
    bench.run(500);
    TableView table = flushed_table(bench);
    uint32_t free_now = bench.apb_read(MTC_FREE_FRAMES);
    TB_CHECK(free_now == l.frame_count - table.states[kNear], "round %u: FREE_FRAMES %u with %u NEAR pages of %llu "
             "frames",
             round, free_now, table.states[kNear], (unsigned long long)l.frame_count);
  }
  tb_note("review4_prefetch_churn: %u zero fills and %u releases over %u rounds", fills, releases, rounds);
  expect_log_codes(bench, "review4_prefetch_churn", {});
  bench.audit();
  TableView table = flushed_table(bench);
  bench.enable(false);
  bench.run(3000);
  uint32_t status = bench.command(MTC_OP_SAVE);
  TB_CHECK(!(status & MTC_CMD_STATUS_ERROR), "SAVE ended with an error (CMD_STATUS %#x)", status);
  RingReport report = audit_allocator(bench, table);
  for (unsigned c = 0; c < 8; c++)
    TB_CHECK(report.lost[c] == 0, "%u slots of class %u are neither owned nor free", report.lost[c], c);
  print_stats(bench, "review4_prefetch_churn");
}

// Demand reads of FAR pages in every burst shape, all accepted together, whose starts are withdrawn because the
// far tier answers after the watchdog. Each read must end with all of its beats poisoned.
TOP_TEST(review4_withdraw_burst_shapes) {
  Layout& l = bench.model.layout;
  l.page_count = 256;
  l.frame_count = 32;
  bench.clear_table();
  preload_near_range(bench, 0, 4);
  const uint64_t far_first = 64;
  auto contents = far_contents(6);
  for (unsigned i = 0; i < 6; i++) bench.preload_far(far_first + i, contents[i]);
  const unsigned far_latency = unsigned(bench.args.num("far_latency", 800));
  const uint32_t timeout = uint32_t(bench.args.num("timeout", 300));
  bench.far.config.latency_min = bench.far.config.latency_max = far_latency;
  bench.far.config.ready_percent = 100;
  bench.start();
  bench.host.config.valid_percent = 100;
  bench.host.config.rready_percent = 100;
  bench.apb_write(MTC_JOB_TIMEOUT, timeout);

  auto page_addr = [&](unsigned i) { return (far_first + i) << 12; };
  std::vector<HostTxnPtr> reads = {
      make_read(1, page_addr(0) + 20 * 64, 255, 3, kIncr),      // lines 20 to 51 in 8-byte beats
      make_read(2, page_addr(1) + 50 * 64, 15, 6, kWrap),       // lines 50 to 63, then 48 and 49
      make_read(3, page_addr(2) + 63 * 64 + 4, 15, 2, kFixed),  // line 63, sixteen times
      make_read(4, page_addr(3) + 4095, 0, 0, kIncr),           // the last byte
      make_read(5, page_addr(4), 63, 6, kIncr),                 // the whole page
      make_read(6, page_addr(5) + 10 * 64 + 48, 3, 4, kWrap),   // one line, wrapped
  };
  for (unsigned i = 0; i < reads.size(); i++) {
    auto& info = bench.model.page(far_first + i);
    info.may_error = true;
    info.quarantine_on_error = false;
    bench.host.push(reads[i]);
  }
  const uint64_t bound = 4 * (uint64_t(timeout) + far_latency + kStreamBound);
  bench.watchdog_cycles = 2 * bound;
  uint64_t pushed = bench.cycle;
  for (auto& read : reads) wait_done(bench, read, bound - (bench.cycle - pushed));
  std::string text;
  for (auto& read : reads)
    text += " [" + std::to_string(read->beats.size()) + " beats, " +
            (read->done ? std::to_string(read->poisoned_beats()) + " poisoned after " +
                              std::to_string(read->done_cycle - pushed)
                        : std::to_string(read->beats_seen) + " seen, open") +
            "]";
  auto counters = bench.read_counters();
  tb_note("review4_withdraw_burst_shapes: JOB_TIMEOUT %u, far latency %u:%s, JOB_TIMEOUT %u", timeout, far_latency,
          text.c_str(), counters[MTC_CNT_JOB_TIMEOUT]);
  for (unsigned i = 0; i < reads.size(); i++) {
    TB_CHECK(reads[i]->done, "read %u of FAR page %llu has %u of %zu beats", i, (unsigned long long)(far_first + i),
             reads[i]->beats_seen, reads[i]->beats.size());
    TB_CHECK(reads[i]->poisoned_beats() == reads[i]->beats.size(), "read %u returned %zu unpoisoned beats although "
             "its job timed out before the stream arrived",
             i, reads[i]->beats.size() - reads[i]->poisoned_beats());
  }
  TB_CHECK(counters[MTC_CNT_RETIRED] == 0, "RETIRED %u", counters[MTC_CNT_RETIRED]);

  // The pages stayed FAR and read back with the normal bound
  bench.run(far_latency + 400);
  bench.apb_write(MTC_JOB_TIMEOUT, MTC_JOB_TIMEOUT_RESET);
  bench.far.config.latency_min = bench.far.config.latency_max = 60;
  for (unsigned i = 0; i < reads.size(); i++) bench.model.page(far_first + i).may_error = false;
  for (unsigned i = 0; i < reads.size(); i++) bench.host.push(make_read(uint8_t(i), page_addr(i), 63, 6, kIncr));
  bench.drain(100000);
  expect_log_codes(bench, "review4_withdraw_burst_shapes", {MTC_ERR_JOB_TIMEOUT});
  print_stats(bench, "review4_withdraw_burst_shapes");
  bench.audit();
}

// Write-backs fail for good in two table blocks far apart. Only the pages of those two blocks may read as
// QUARANTINED afterwards, and the blocks between them must go on working.
TOP_TEST(review4_failed_blocks_apart) {
  Layout& l = bench.model.layout;
  l.page_count = 4096;
  l.frame_count = 64;
  if (bench.args.num("high_table", 0)) l.table_base = 0x0FFFF8000ULL;
  bench.clear_table();
  const uint64_t first_block = bench.args.num("first_block", 1), second_block = bench.args.num("second_block", 10);
  const std::vector<uint64_t> failing = {first_block * 256 + 3, second_block * 256 + 9};
  std::vector<uint64_t> healthy;
  for (uint64_t block : {uint64_t(0), first_block + 1, (first_block + second_block) / 2, second_block - 1,
                         second_block + 1})
    healthy.push_back(block * 256 + 5);
  for (uint64_t page : failing) bench.preload_near(page, random_page(bench.rng));
  for (uint64_t page : healthy) bench.preload_near(page, random_page(bench.rng));
  bench.start();

  // Dirty entries for the two failing pages, then their write-backs answer SLVERR for good
  for (uint64_t page : failing) bench.host.push(line_write(bench.rng, 1, page, 0, 1));
  bench.drain();
  for (uint64_t page : failing) {
    MemFault fault;
    fault.kind = MemFault::kSlverr;
    fault.on_read = false;
    fault.on_write = true;
    fault.low = l.entry_addr(page);
    fault.high = fault.low + 16;
    bench.near.faults.push_back(fault);
  }
  for (uint64_t page : failing)
    for (uint64_t other = page & ~255ULL; other < (page & ~255ULL) + 256; other++) bench.model.page(other).may_error = true;
  uint32_t status = bench.command(MTC_OP_FLUSH);
  std::set<uint64_t> logged;
  for (auto& entry : bench.pop_log()) {
    tb_note("review4_failed_blocks_apart: log code %u page %#llx", entry.code, (unsigned long long)entry.page);
    TB_CHECK(entry.code == MTC_ERR_META_WB_SLVERR, "unexpected log code %u", entry.code);
    logged.insert(entry.page);
  }
  tb_note("review4_failed_blocks_apart: FLUSH status %#x, write-back failures %d and %d", status,
          bench.near.faults[0].hits, bench.near.faults[1].hits);
  for (uint64_t page : failing)
    TB_CHECK(logged.count(page), "no ErrMetaWbSlverr report for page %llu", (unsigned long long)page);

  // Pages of the healthy blocks, none of them cached yet, read and write as before
  for (uint64_t page : healthy) {
    bench.host.push(line_read(2, page, 0, 64));
    bench.host.push(line_write(bench.rng, 3, page, 9, 1));
  }
  bench.drain();
  for (uint64_t page : failing) bench.model.page(page).quarantined_since = bench.cycle;
  for (uint64_t page : failing) bench.host.push(line_read(4, page, 0, 1));
  bench.drain();
  std::string text;
  for (uint64_t page : healthy) text += " " + std::to_string(page);
  tb_note("review4_failed_blocks_apart: failed blocks %llu and %llu, healthy pages read back:%s",
          (unsigned long long)first_block, (unsigned long long)second_block, text.c_str());
  bench.near.faults.clear();
  print_stats(bench, "review4_failed_blocks_apart");
}

// PAGE_COUNT lowered and raised on a disabled block, with requests on both sides of the limit in the first cycles
// after ENABLE is set again
TOP_TEST(review4_page_count_change) {
  Layout& l = bench.model.layout;
  l.page_count = 256;
  l.frame_count = 32;
  bench.clear_table();
  preload_near_range(bench, 0, 4);
  preload_near_range(bench, 120, 4);
  bench.start();
  bench.host.config.valid_percent = 100;
  bench.host.config.rready_percent = 100;
  bench.host.config.bready_percent = 100;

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
    tb_note("review4_page_count_change: PAGE_COUNT %llu, first request accepted %llu cycles after ENABLE, %u DECERR",
            (unsigned long long)limit, (unsigned long long)(requests[0]->accept_cycle - pushed), decerr);
    TB_CHECK(decerr == 2 * (124 - std::min<uint64_t>(limit, 124)), "%u DECERR answers with PAGE_COUNT %llu", decerr,
             (unsigned long long)limit);
  }
  bench.audit();
  print_stats(bench, "review4_page_count_change");
}
