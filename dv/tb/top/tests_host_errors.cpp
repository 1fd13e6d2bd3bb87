// Error reports of host traffic
#include <algorithm>
#include <set>

#include "mtc_regs.h"
#include "tests.h"

namespace {

struct FailedRead {
  uint64_t page;
  unsigned first_line, lines;
  std::set<unsigned> failed;
  HostTxnPtr read;
};

void fail_lines(Bench& bench, uint32_t frame, const std::set<unsigned>& lines) {
  for (unsigned line : lines) {
    MemFault fault;
    fault.low = bench.model.layout.frame_addr(frame) + 64 * line;
    fault.high = fault.low + 64;
    fault.count = 1;
    bench.near.faults.push_back(fault);
  }
}

// Poison on exactly the failed lines, and OKAY with data on every other line
void check_poison(const FailedRead& item) {
  const HostTxn& read = *item.read;
  TB_CHECK(read.done, "read of page %#llx did not finish", (unsigned long long)item.page);
  TB_CHECK(read.rpoison.size() == item.lines, "read of page %#llx returned %zu beats", (unsigned long long)item.page,
           read.rpoison.size());
  for (unsigned beat = 0; beat < item.lines; beat++) {
    unsigned line = item.first_line + beat;
    bool failed = item.failed.count(line) != 0;
    TB_CHECK(bool(read.rpoison[beat]) == failed, "page %#llx line %u: poison %u, line %s", (unsigned long long)item.page,
             line, read.rpoison[beat], failed ? "failed" : "good");
    TB_CHECK(read.rresp[beat] == (failed ? kSlverr : kOkay), "page %#llx line %u: RRESP %u", (unsigned long long)item.page,
             line, read.rresp[beat]);
  }
}

}  // namespace

// A read with several near SLVERR lines gives one HOST_NEAR_SLVERR report, so two reads give two
TOP_TEST(host_errors_multi_line) {
  const uint64_t first_page = 40;
  bench.clear_table();
  std::vector<uint32_t> frames;
  for (unsigned i = 0; i < 4; i++) frames.push_back(bench.preload_near(first_page + i, random_page(bench.rng)));
  bench.start();
  bench.host.config.rready_percent = unsigned(bench.args.num("rready", 100));

  // Warm the entries, so the faults meet only the frame reads
  for (unsigned i = 0; i < 4; i++) bench.host.push(line_read(uint8_t(i), first_page + i, 0, 1));
  bench.drain();
  TB_CHECK(bench.pop_log().empty(), "log entries before any fault");

  // Random failed lines, at least two per read
  std::vector<FailedRead> rounds[2];
  auto pick_lines = [&](unsigned first, unsigned lines, unsigned count) {
    std::set<unsigned> failed;
    while (failed.size() < count) failed.insert(first + unsigned(bench.rng.below(lines)));
    return failed;
  };
  rounds[0].push_back(FailedRead{first_page, 0, 64, pick_lines(0, 64, 2 + unsigned(bench.rng.below(10))), nullptr});
  rounds[1].push_back(FailedRead{first_page + 1, 8, 24, pick_lines(8, 24, 24), nullptr});
  rounds[1].push_back(FailedRead{first_page + 2, 32, 32, pick_lines(32, 32, 2 + unsigned(bench.rng.below(6))), nullptr});

  uint32_t issued = 0;
  for (auto& round : rounds) {
    uint32_t slverr_before = bench.read_counters()[MTC_CNT_NEAR_SLVERR];
    bench.apb_write(MTC_IRQ_STATUS, MTC_IRQ_NEAR_SLVERR);
    for (auto& item : round) {
      fail_lines(bench, frames[item.page - first_page], item.failed);
      for (unsigned line : item.failed) bench.model.page(item.page).may_poison_lines.insert(line);
      item.read = line_read(uint8_t(8 + issued++), item.page, item.first_line, item.lines);
      bench.host.push(item.read);
    }
    bench.drain();

    // One report per read, in the order of the reads' first failed beats
    for (auto& item : round) check_poison(item);
    auto log = bench.pop_log();
    TB_CHECK(log.size() == round.size(), "%zu log entries for %zu reads with failed lines", log.size(), round.size());
    std::set<uint64_t> pages;
    for (auto& entry : log) {
      tb_note("host_errors_multi_line: code %u source %u page %#llx syndrome %#x quarantined %d", entry.code,
              entry.source, (unsigned long long)entry.page, entry.syndrome, entry.quarantined);
      TB_CHECK(entry.code == MTC_ERR_HOST_NEAR_SLVERR && entry.source == MTC_SRC_HOST, "log entry code %u source %u",
               entry.code, entry.source);
      TB_CHECK(!entry.quarantined && entry.syndrome == 0, "log entry of page %#llx: quarantined %d syndrome %#x",
               (unsigned long long)entry.page, entry.quarantined, entry.syndrome);
      pages.insert(entry.page);
    }
    for (auto& item : round)
      TB_CHECK(pages.count(item.page), "no log entry for the read of page %#llx", (unsigned long long)item.page);
    uint32_t slverr_after = bench.read_counters()[MTC_CNT_NEAR_SLVERR];
    TB_CHECK(slverr_after == slverr_before + round.size(), "NEAR_SLVERR counter moved from %u to %u for %zu reads",
             slverr_before, slverr_after, round.size());
    TB_CHECK(bench.apb_read(MTC_IRQ_STATUS) & MTC_IRQ_NEAR_SLVERR, "NEAR_SLVERR interrupt status not raised");
    TB_CHECK(bench.apb_read(MTC_LOG_OVERFLOW) == 0, "reports lost to a full log");
  }

  // The faults were one-shot and the pages stay NEAR, so the same reads now succeed
  for (auto& round : rounds)
    for (auto& item : round) {
      item.failed.clear();
      item.read = line_read(uint8_t(8 + issued++), item.page, item.first_line, item.lines);
      bench.host.push(item.read);
      bench.drain();
      check_poison(item);
    }
  TB_CHECK(bench.pop_log().empty(), "log entries after the faults were used up");
  print_stats(bench, "host_errors_multi_line");
  bench.audit();
}

// Failed host reads and writes answered back to back, so both kinds of report queue at once. Every failed read
// must still be logged once and every failed write at least once.
TOP_TEST(host_errors_back_to_back) {
  const unsigned count = 24;
  const uint64_t read_base = 100, write_base = 200;
  bench.clear_table();
  std::vector<uint32_t> read_frames, write_frames;
  for (unsigned i = 0; i < count; i++) {
    read_frames.push_back(bench.preload_near(read_base + i, random_page(bench.rng)));
    write_frames.push_back(bench.preload_near(write_base + i, random_page(bench.rng)));
  }
  bench.start();
  bench.host.config.rready_percent = 100;

  // Warm the entries on a line the faults leave alone
  for (unsigned i = 0; i < count; i++) {
    bench.host.push(line_read(uint8_t(i), read_base + i, 1, 1));
    bench.host.push(line_read(uint8_t(i), write_base + i, 1, 1));
  }
  bench.drain();

  for (unsigned i = 0; i < count; i++) {
    MemFault read_fault;
    read_fault.low = bench.model.layout.frame_addr(read_frames[i]);
    read_fault.high = read_fault.low + 64;
    read_fault.count = 1;
    bench.near.faults.push_back(read_fault);
    bench.model.page(read_base + i).may_poison_lines.insert(0);

    MemFault write_fault = read_fault;
    write_fault.low = bench.model.layout.frame_addr(write_frames[i]);
    write_fault.high = write_fault.low + 64;
    write_fault.on_read = false;
    write_fault.on_write = true;
    bench.near.faults.push_back(write_fault);
    bench.model.page(write_base + i).write_may_fail = true;
  }

  std::vector<HostTxnPtr> reads, writes;
  for (unsigned i = 0; i < count; i++) {
    reads.push_back(line_read(uint8_t(i), read_base + i, 0, 1));
    writes.push_back(line_write(bench.rng, uint8_t(64 + i), write_base + i, 0, 1));
    bench.host.push(reads.back());
    bench.host.push(writes.back());
  }
  bench.drain();

  for (unsigned i = 0; i < count; i++) {
    TB_CHECK(reads[i]->rpoison[0] && reads[i]->rresp[0] == kSlverr, "read of page %llu not poisoned",
             (unsigned long long)(read_base + i));
    TB_CHECK(writes[i]->bresp == kSlverr, "write to page %llu answered %u", (unsigned long long)(write_base + i),
             writes[i]->bresp);
  }
  std::map<uint64_t, unsigned> reports;
  auto log = bench.pop_log();
  for (auto& entry : log) {
    TB_CHECK(entry.code == MTC_ERR_HOST_NEAR_SLVERR && entry.source == MTC_SRC_HOST, "log entry code %u source %u",
             entry.code, entry.source);
    reports[entry.page]++;
  }
  unsigned read_logged = 0, write_logged = 0;
  for (unsigned i = 0; i < count; i++) {
    read_logged += reports[read_base + i] == 1;
    write_logged += reports[write_base + i] >= 1;
  }
  tb_note("host_errors_back_to_back: %zu log entries, %u of %u failed reads and %u of %u failed writes logged",
          log.size(), read_logged, count, write_logged, count);
  TB_CHECK(read_logged == count && write_logged == count, "%u of %u failed reads and %u of %u failed writes logged",
           read_logged, count, write_logged, count);
  TB_CHECK(bench.apb_read(MTC_LOG_OVERFLOW) == 0, "reports lost to a full log");
  print_stats(bench, "host_errors_back_to_back");
  bench.audit();
}
