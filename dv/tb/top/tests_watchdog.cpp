#include <algorithm>

#include "mtc_regs.h"
#include "races.h"

namespace {

constexpr unsigned kSourceMigrate = 3;
constexpr uint64_t kStreamBound = 1200;

void wait_done(Bench& bench, const HostTxnPtr& txn, uint64_t limit) {
  uint64_t start = bench.cycle;
  while (!txn->done && bench.cycle - start < limit) bench.run(10);
}

// FAR pages from 64 on, behind a far tier that answers every burst after far_latency cycles
void start_slow_far(Bench& bench, unsigned far_pages, unsigned far_latency) {
  Layout& l = bench.model.layout;
  l.page_count = 256;
  l.frame_count = 32;
  bench.clear_table();
  preload_near_range(bench, 0, 4);
  auto contents = far_contents(far_pages);
  for (unsigned i = 0; i < far_pages; i++) bench.preload_far(64 + i, contents[i]);
  bench.far.config.latency_min = bench.far.config.latency_max = far_latency;
  bench.far.config.ready_percent = 100;
  bench.start();
}

}  // namespace

// JOB_TIMEOUT swept across the time a second and third read wait for the decoder, so the watchdog fires
// before, at and after the decoder takes their start
TOP_TEST(withdraw_watchdog) {
  Layout& l = bench.model.layout;
  const unsigned first = unsigned(bench.args.num("first", 100));
  const unsigned last = unsigned(bench.args.num("last", 700));
  const unsigned stride = unsigned(bench.args.num("stride", 6));
  const unsigned rounds = (last - first) / stride + 1;
  const unsigned together = unsigned(bench.args.num("together", 3));
  const bool writes = bench.args.has("writes");
  l.page_count = 64 + 3 * rounds;
  l.frame_count = 3 * rounds + 16;
  bench.clear_table();
  preload_near_range(bench, 0, 4);
  auto contents = far_contents(3 * rounds);
  for (unsigned i = 0; i < 3 * rounds; i++) bench.preload_far(64 + i, contents[i], i % 4 == 3);
  fixed_latency(bench.near, 60);
  fixed_latency(bench.far, 60);
  bench.start();
  full_speed_host(bench);

  unsigned timeouts = 0, retired = 0, partial = 0, full = 0, clean = 0, late_writes = 0;
  uint64_t slowest = 0;
  for (unsigned round = 0; round < rounds; round++) {
    uint32_t timeout = first + round * stride;
    // Every fourth round lowers the bound only after the jobs have started
    bool mid_job = round % 4 == 3;
    if (!mid_job) bench.apb_write(MTC_JOB_TIMEOUT, timeout);
    std::vector<HostTxnPtr> reads;
    for (unsigned k = 0; k < together; k++) {
      uint64_t page = 64 + 3 * round + k;
      auto& info = bench.model.page(page);
      info.may_error = true;
      info.quarantine_on_error = false;
      auto read = writes ? line_write(bench.rng, uint8_t(k), page, 60, 4) : line_read(uint8_t(k), page, 60, 4);
      reads.push_back(read);
      bench.host.push(read);
    }
    if (mid_job) {
      bench.run(80);
      bench.apb_write(MTC_JOB_TIMEOUT, timeout);
      late_writes++;
    }
    uint64_t pushed = bench.cycle;
    auto all_done = [&] {
      for (auto& read : reads)
        if (!read->done) return false;
      return true;
    };
    while (!all_done() && bench.cycle - pushed < 15000) bench.run(10);
    if (!all_done()) {
      std::string text;
      for (auto& read : reads)
        text += " [page " + std::to_string(read->page()) + (read->accepted ? " accepted" : " not accepted") + ", " +
                (read->write ? std::string(read->done ? "B seen" : "no B") : std::to_string(read->beats_seen) +
                 " of 4 beats") + "]";
      tb_fail("JOB_TIMEOUT %u%s: requests to FAR pages still open 15,000 cycles after they were issued:%s",
              timeout, mid_job ? " (written mid-job)" : "", text.c_str());
    }
    bench.drain();
    for (auto& read : reads) {
      if (read->write) {
        read->bresp == kOkay ? clean++ : full++;
        continue;
      }
      unsigned poisoned = read->poisoned_beats();
      poisoned == read->rpoison.size() ? full++ : poisoned ? partial++ : clean++;
      slowest = std::max(slowest, read->done_cycle - read->accept_cycle);
    }

    // A job that timed out leaves its page as it was, so a read with the normal bound returns the page
    bench.apb_write(MTC_JOB_TIMEOUT, MTC_JOB_TIMEOUT_RESET);
    bench.run(200);
    for (unsigned k = 0; k < 3; k++) bench.model.page(64 + 3 * round + k).may_error = false;
    for (unsigned k = 0; k < 3; k++) bench.host.push(line_read(uint8_t(8 + k), 64 + 3 * round + k, 0, 64));
    bench.drain();
    auto log = bench.pop_log();
    for (auto& entry : log) {
      TB_CHECK(entry.code == MTC_ERR_JOB_TIMEOUT || entry.code == MTC_ERR_RETIRED, "withdraw_watchdog: log code %u "
               "for page %#llx",
               entry.code, (unsigned long long)entry.page);
      timeouts += entry.code == MTC_ERR_JOB_TIMEOUT;
      retired += entry.code == MTC_ERR_RETIRED;
    }
  }
  bench.run(2000);
  auto counters = bench.read_counters();
  tb_note("withdraw_watchdog: JOB_TIMEOUT %u to %u in steps of %u (%u written mid-job), reads clean %u, partly "
          "poisoned %u, fully poisoned %u, slowest %llu cycles; JOB_TIMEOUT %u PROMOTION %u RETIRED %u, %u timeouts "
          "logged",
          first, first + (rounds - 1) * stride, stride, late_writes, clean, partial, full,
          (unsigned long long)slowest, counters[MTC_CNT_JOB_TIMEOUT], counters[MTC_CNT_PROMOTION],
          counters[MTC_CNT_RETIRED], timeouts);
  TB_CHECK(counters[MTC_CNT_JOB_TIMEOUT] == timeouts, "JOB_TIMEOUT counter %u, %u entries logged",
           counters[MTC_CNT_JOB_TIMEOUT], timeouts);
  TB_CHECK(timeouts > 0 && clean > 0, "the sweep never reached both a timeout and a clean read");
  TB_CHECK(counters[MTC_CNT_RETIRED] == retired, "RETIRED counter %u, %u entries logged", counters[MTC_CNT_RETIRED],
           retired);

  // Every frame is held by a NEAR page, retired, or back in the allocator
  bench.audit();
  TableView table = read_table(bench);
  uint32_t free_frames = bench.apb_read(MTC_FREE_FRAMES);
  TB_CHECK(free_frames + table.states[kNear] + retired == l.frame_count,
           "FREE_FRAMES %u with %u NEAR pages, %u frames retired and %llu frames", free_frames, table.states[kNear],
           retired, (unsigned long long)l.frame_count);
  print_stats(bench, "withdraw_watchdog");
}

// One demand read at a time whose watchdog fires while its far beats are still on their way, so
// before its decode starts, or with +far_latency=60 in the middle of its decode. The read must end, and the frame
// the job took must come back, because every write to it answers.
TOP_TEST(timeout_before_decode) {
  const unsigned far_latency = unsigned(bench.args.num("far_latency", 800));
  const uint32_t timeout = uint32_t(bench.args.num("timeout", 300));
  start_slow_far(bench, 4, far_latency);
  bench.host.config.rready_percent = 100;
  bench.apb_write(MTC_JOB_TIMEOUT, timeout);

  unsigned frame_writes = 0;
  bench.near.on_aw = [&](uint8_t id, uint64_t, unsigned) { frame_writes += (id >> 6) == kSourceMigrate; };
  uint32_t free_before = bench.apb_read(MTC_FREE_FRAMES);
  for (unsigned i = 0; i < 4; i++) {
    uint64_t page = 64 + i;
    auto& info = bench.model.page(page);
    info.may_error = true;
    info.quarantine_on_error = false;
    auto read = i % 2 ? line_read(uint8_t(i), page, 0, 64) : line_read(uint8_t(i), page, 60, 4);
    bench.host.push(read);
    uint64_t bound = timeout + far_latency + kStreamBound;
    uint64_t pushed = bench.cycle;
    while (!read->done && bench.cycle - pushed < 4 * bound) bench.run(10);
    TB_CHECK(read->done, "read of page %#llx has %u of %zu beats %llu cycles after it was issued, JOB_TIMEOUT %u and "
             "far latency %u",
             (unsigned long long)page, read->beats_seen, read->beats.size(), (unsigned long long)(bench.cycle - pushed),
             timeout, far_latency);
    TB_CHECK(far_latency < timeout || read->poisoned_beats() == read->beats.size(), "read of page %#llx returned data "
             "although its job timed out before the stream arrived",
             (unsigned long long)page);
    bench.drain();
    bench.run(far_latency + 400);
  }
  auto counters = bench.read_counters();
  auto log = bench.pop_log();
  unsigned timeouts = 0, retired = 0;
  for (auto& entry : log) {
    tb_note("timeout_before_decode: log code %u page %#llx syndrome %#x", entry.code, (unsigned long long)entry.page,
            entry.syndrome);
    timeouts += entry.code == MTC_ERR_JOB_TIMEOUT;
    retired += entry.code == MTC_ERR_RETIRED;
  }
  uint32_t free_after = bench.apb_read(MTC_FREE_FRAMES);
  tb_note("timeout_before_decode: JOB_TIMEOUT %u, far latency %u: %u timeouts and %u retired frames logged, %u "
          "frame writes issued, FREE_FRAMES %u before and %u after",
          timeout, far_latency, timeouts, retired, frame_writes, free_before, free_after);
  TB_CHECK(timeouts == 4 && counters[MTC_CNT_JOB_TIMEOUT] == 4, "%u timeouts logged, JOB_TIMEOUT counter %u",
           timeouts, counters[MTC_CNT_JOB_TIMEOUT]);
  TB_CHECK(retired == 0 && free_after == free_before, "%u frames retired and FREE_FRAMES %u after %u, although no "
           "frame write failed (%u issued)",
           retired, free_after, free_before, frame_writes);

  // The pages stayed FAR, so reads with the normal bound return them
  bench.apb_write(MTC_JOB_TIMEOUT, MTC_JOB_TIMEOUT_RESET);
  for (unsigned i = 0; i < 4; i++) bench.model.page(64 + i).may_error = false;
  for (unsigned i = 0; i < 4; i++) bench.host.push(line_read(uint8_t(i), 64 + i, 0, 64));
  bench.drain(100000);
  bench.near.on_aw = nullptr;
  print_stats(bench, "timeout_before_decode");
  bench.audit();
}

// A host write to a FAR page whose promotion times out. The page stays FAR, and the write must end rather
// than replay into a new promotion that times out the same way.
TOP_TEST(timeout_write_far) {
  const unsigned far_latency = unsigned(bench.args.num("far_latency", 800));
  const uint32_t timeout = uint32_t(bench.args.num("timeout", 300));
  start_slow_far(bench, 2, far_latency);
  bench.host.config.bready_percent = 100;
  bench.apb_write(MTC_JOB_TIMEOUT, timeout);
  uint32_t free_before = bench.apb_read(MTC_FREE_FRAMES);

  auto& info = bench.model.page(64);
  info.may_error = true;
  info.quarantine_on_error = false;
  auto write = line_write(bench.rng, 1, 64, 10, 1);
  bench.host.push(write);
  const uint64_t bound = 3 * (uint64_t(timeout) + far_latency + kStreamBound);
  uint64_t pushed = bench.cycle;
  bench.watchdog_cycles = 4 * bound;
  while (!write->done && bench.cycle - pushed < bound) bench.run(10);
  bench.run(far_latency + 400);
  auto counters = bench.read_counters();
  tb_note("timeout_write_far: JOB_TIMEOUT %u, far latency %u: write %s after %llu cycles, JOB_TIMEOUT %u RETIRED %u, "
          "FREE_FRAMES %u before and %u after",
          timeout, far_latency, write->done ? (write->bresp == kOkay ? "OKAY" : "SLVERR") : "not answered",
          (unsigned long long)(bench.cycle - pushed), counters[MTC_CNT_JOB_TIMEOUT], counters[MTC_CNT_RETIRED],
          free_before, bench.apb_read(MTC_FREE_FRAMES));
  TB_CHECK(write->done, "the write to a FAR page has no B %llu cycles after it was issued, after %u promotions timed "
           "out",
           (unsigned long long)bound, counters[MTC_CNT_JOB_TIMEOUT]);
  TB_CHECK(counters[MTC_CNT_RETIRED] == 0, "%u frames retired", counters[MTC_CNT_RETIRED]);

  // With the normal bound the page is promoted and keeps any write that answered OKAY
  bench.apb_write(MTC_JOB_TIMEOUT, MTC_JOB_TIMEOUT_RESET);
  bench.far.config.latency_min = bench.far.config.latency_max = 60;
  info.may_error = false;
  bench.host.push(line_read(2, 64, 0, 64));
  bench.drain(100000);
  bench.pop_log();
  print_stats(bench, "timeout_write_far");
  bench.audit();
}

// Demand reads of FAR pages in every burst shape, all accepted together, whose starts are withdrawn because the
// far tier answers after the watchdog. Each read must end with all of its beats poisoned.
TOP_TEST(withdraw_burst_shapes) {
  const uint64_t far_first = 64;
  const unsigned far_latency = unsigned(bench.args.num("far_latency", 800));
  const uint32_t timeout = uint32_t(bench.args.num("timeout", 300));
  start_slow_far(bench, 6, far_latency);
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
  tb_note("withdraw_burst_shapes: JOB_TIMEOUT %u, far latency %u:%s, JOB_TIMEOUT %u", timeout, far_latency,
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
  expect_log_codes(bench, "withdraw_burst_shapes", {MTC_ERR_JOB_TIMEOUT});
  print_stats(bench, "withdraw_burst_shapes");
  bench.audit();
}

// Four write promotions time out and hold every lock entry. A write to a ZERO page waits for any unlock, and the
// failed unlock of another page must wake it to replay, not answer it SLVERR.
TOP_TEST(failed_unlock_other_page) {
  const uint64_t far_first = 64, zero_page = 200;
  const unsigned far_latency = unsigned(bench.args.num("far_latency", 800));
  const uint32_t timeout = uint32_t(bench.args.num("timeout", 300));
  start_slow_far(bench, 4, far_latency);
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
  tb_note("failed_unlock_other_page: JOB_TIMEOUT %u, far latency %u: ZERO page write %s %llu cycles after "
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
  expect_log_codes(bench, "failed_unlock_other_page", {MTC_ERR_JOB_TIMEOUT});
  print_stats(bench, "failed_unlock_other_page");
  bench.audit();
}

// A write to a ZERO page whose zero fill passes its watchdog, with JOB_TIMEOUT 1, or with +near_delay on the B of
// every frame write. The page stays ZERO and the write answers SLVERR after one timeout, rather than replaying into
// a new zero fill that fails the same way.
TOP_TEST(timeout_zero_fill) {
  const uint64_t zero_page = 200;
  const uint32_t timeout = uint32_t(bench.args.num("timeout", 1));
  const unsigned near_delay = unsigned(bench.args.num("near_delay", 0));
  Layout& l = bench.model.layout;
  l.page_count = 256;
  l.frame_count = 32;
  bench.clear_table();
  preload_near_range(bench, 0, 4);
  bench.preload_zero(zero_page);
  if (near_delay) {
    MemFault slow;
    slow.kind = MemFault::kDelay;
    slow.on_read = false;
    slow.on_write = true;
    slow.low = l.frame_addr(bench.frames_used);
    slow.high = l.frame_addr(l.frame_count);
    slow.delay = near_delay;
    bench.near.faults.push_back(slow);
  }
  bench.start();
  bench.host.config.bready_percent = 100;
  bench.apb_write(MTC_JOB_TIMEOUT, timeout);
  const uint32_t free_before = bench.apb_read(MTC_FREE_FRAMES);

  auto& info = bench.model.page(zero_page);
  info.may_error = true;
  info.quarantine_on_error = false;
  auto write = line_write(bench.rng, 1, zero_page, 7, 1);
  bench.host.push(write);
  const uint64_t pushed = bench.cycle;

  // One job's bound: its watchdog, the frame write wait after it and the unlock
  const uint64_t bound = uint64_t(timeout) + near_delay + 4096 + 2000;
  bench.watchdog_cycles = 4 * bound;
  while (!write->done && bench.cycle - pushed < bound) bench.run(10);
  const uint64_t waited = (write->done ? write->done_cycle : bench.cycle) - pushed;
  bench.run(near_delay + 400);
  auto counters = bench.read_counters();
  const uint32_t free_after = bench.apb_read(MTC_FREE_FRAMES);
  auto log = bench.pop_log();
  unsigned quarantined = 0;
  for (auto& entry : log) {
    TB_CHECK(entry.code == MTC_ERR_JOB_TIMEOUT && entry.page == zero_page, "log code %u for page %#llx",
             entry.code, (unsigned long long)entry.page);
    quarantined += entry.quarantined;
  }
  tb_note("timeout_zero_fill: JOB_TIMEOUT %u, near write delay %u: write %s after %llu cycles, JOB_TIMEOUT %u "
          "RETIRED %u, %zu log entries, FREE_FRAMES %u before and %u after",
          timeout, near_delay, write->done ? (write->bresp == kOkay ? "OKAY" : "SLVERR") : "not answered",
          (unsigned long long)waited, counters[MTC_CNT_JOB_TIMEOUT], counters[MTC_CNT_RETIRED], log.size(),
          free_before, free_after);
  TB_CHECK(write->done, "the write to a ZERO page has no B %llu cycles after it was issued, after %u zero fills timed "
           "out",
           (unsigned long long)bound, counters[MTC_CNT_JOB_TIMEOUT]);
  TB_CHECK(write->bresp == kSlverr, "the write whose zero fill timed out answered %u", write->bresp);
  TB_CHECK(counters[MTC_CNT_JOB_TIMEOUT] == 1, "JOB_TIMEOUT counted %u times for one write",
           counters[MTC_CNT_JOB_TIMEOUT]);
  TB_CHECK(quarantined == 0, "the page was quarantined by a zero fill that only timed out");
  TB_CHECK(counters[MTC_CNT_RETIRED] == 0 && free_after == free_before,
           "%u frames retired and FREE_FRAMES %u after %u, although every frame write answered OKAY",
           counters[MTC_CNT_RETIRED], free_after, free_before);

  // The page is still ZERO, and with the normal bound the next write fills it
  bench.near.faults.clear();
  bench.apb_write(MTC_JOB_TIMEOUT, MTC_JOB_TIMEOUT_RESET);
  bench.host.push(line_read(2, zero_page, 0, 64));
  bench.drain(100000);
  info.may_error = false;
  auto again = line_write(bench.rng, 3, zero_page, 9, 1);
  bench.host.push(again);
  bench.host.push(line_read(4, zero_page, 0, 64));
  bench.drain(100000);
  TB_CHECK(again->bresp == kOkay, "a write to the ZERO page answered %u once JOB_TIMEOUT was back to its reset value",
           again->bresp);
  print_stats(bench, "timeout_zero_fill");
  bench.audit();
}
