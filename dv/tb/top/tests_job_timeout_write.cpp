#include "mtc_regs.h"
#include "races.h"

namespace {

enum class Stall { kShortTimeout, kSlowFrameWrites };

constexpr uint64_t kTarget = 100;
constexpr unsigned kNearPages = 4;
constexpr unsigned kFrameWriteDelay = 1000;
constexpr unsigned kPostWatchdogWait = 2048;

// A host write to a ZERO page (zero fill) or a FAR page (write promotion) whose job passes its watchdog, either
// because JOB_TIMEOUT is 1 or because the near tier answers the job's frame writes after 1,000 cycles with
// JOB_TIMEOUT at 600. The write must answer SLVERR within the job's bound, the timeout must be logged once, the
// page must keep its state, and NEAR pages must be served meanwhile.
void timed_out_write(Bench& bench, bool far_page, Stall stall, const char* name) {
  Layout& l = bench.model.layout;
  l.page_count = 256;
  l.frame_count = 32;
  bench.clear_table();
  preload_near_range(bench, 0, kNearPages);
  EntryFields before{};
  if (far_page) {
    bench.preload_far(kTarget, far_contents(1)[0]);
    before = unpack_fields(bench.read_raw_entry(kTarget));
  } else {
    bench.preload_zero(kTarget);
  }
  fixed_latency(bench.far, 60);

  // Frames from here on are the ones the allocator hands out
  const uint64_t free_low = l.frame_addr(bench.frames_used), free_high = l.frame_addr(l.frame_count);
  bench.start();
  bench.host.config.bready_percent = 100;
  const uint32_t timeout = stall == Stall::kShortTimeout ? 1 : 600;
  bench.apb_write(MTC_JOB_TIMEOUT, timeout);
  if (stall == Stall::kSlowFrameWrites) {
    MemFault slow;
    slow.kind = MemFault::kDelay;
    slow.on_read = false;
    slow.on_write = true;
    slow.low = free_low;
    slow.high = free_high;
    slow.last_beat_only = true;
    slow.delay = kFrameWriteDelay;
    bench.near.faults.push_back(slow);
  }
  const uint32_t free_before = bench.apb_read(MTC_FREE_FRAMES);

  // Lookup with a metadata miss and a re-issue, the watchdog, the wait for outstanding frame writes, the 64
  // lines of the frame and the B
  const uint64_t backstop = bench.apb_read(MTC_RETRY_BACKSTOP);
  const uint64_t max_near_latency = bench.near.config.latency_max;
  const uint64_t bound = 2 * backstop + 4 * max_near_latency + timeout + kPostWatchdogWait + 64 + 256;
  bench.watchdog_cycles = 4 * bound;

  auto& info = bench.model.page(kTarget);
  info.may_error = true;
  info.quarantine_on_error = false;
  auto write = line_write(bench.rng, 1, kTarget, 10, 1);
  bench.host.push(write);
  const uint64_t pushed = bench.cycle;

  // NEAR pages keep being served meanwhile
  std::vector<HostTxnPtr> others;
  for (unsigned i = 0; i < 16; i++) {
    uint64_t page = i % kNearPages;
    others.push_back(i % 2 ? line_read(uint8_t(8 + i % 4), page, bench.rng.below(60), 4)
                           : line_write(bench.rng, uint8_t(8 + i % 4), page, bench.rng.below(60), 4));
    bench.host.push(others.back());
  }
  auto others_done = [&] {
    for (auto& txn : others)
      if (!txn->done) return false;
    return true;
  };

  // With slow frame writes the job lasts long enough for a second write to the page to wait on it as well
  const bool second_wanted = stall == Stall::kSlowFrameWrites;
  HostTxnPtr second;
  auto writes_done = [&] { return write->done && (!second_wanted || (second && second->done)); };
  while ((!writes_done() || !others_done()) && bench.cycle - pushed < bound) {
    if (second_wanted && !second && bench.cycle - pushed >= 200) {
      second = line_write(bench.rng, 5, kTarget, 40, 1);
      bench.host.push(second);
    }
    bench.run(10);
  }
  const uint32_t timeouts_at_bound = read_counter(bench, MTC_CNT_JOB_TIMEOUT);
  TB_CHECK(others_done(), "%s: NEAR page traffic still open %llu cycles after it was issued", name,
           (unsigned long long)bound);
  TB_CHECK(write->done, "%s: the write to the %s page has no B %llu cycles after it was issued (JOB_TIMEOUT %u, "
           "%u timeouts counted)",
           name, far_page ? "FAR" : "ZERO", (unsigned long long)bound, timeout, timeouts_at_bound);
  TB_CHECK(write->bresp == kSlverr, "%s: the write whose job passed its watchdog answered %u, expected SLVERR", name,
           write->bresp);
  if (second_wanted) {
    TB_CHECK(second && second->done, "%s: the second write to the page has no B %llu cycles after the first was "
             "issued", name, (unsigned long long)bound);
    TB_CHECK(second->bresp == kSlverr, "%s: the second write waiting on the failed job answered %u, expected SLVERR",
             name, second->bresp);
  }

  // Nothing repeats once the write has its answer, with the stall still in place
  bench.run(bound);
  auto counters = bench.read_counters();
  auto log = bench.pop_log();
  const uint32_t free_after = bench.apb_read(MTC_FREE_FRAMES);
  tb_note("%s: JOB_TIMEOUT %u: write answered %u after %llu cycles (bound %llu), JOB_TIMEOUT counter %u, RETIRED %u, "
          "%zu log entries, FREE_FRAMES %u before and %u after",
          name, timeout, write->bresp, (unsigned long long)(write->done_cycle - pushed), (unsigned long long)bound,
          counters[MTC_CNT_JOB_TIMEOUT], counters[MTC_CNT_RETIRED], log.size(), free_before, free_after);
  TB_CHECK(counters[MTC_CNT_JOB_TIMEOUT] == 1, "%s: JOB_TIMEOUT counted %u times for one failed job", name,
           counters[MTC_CNT_JOB_TIMEOUT]);
  TB_CHECK(log.size() == 1, "%s: %zu log entries, expected one JOB_TIMEOUT", name, log.size());
  TB_CHECK(log[0].code == MTC_ERR_JOB_TIMEOUT && log[0].source == MTC_SRC_MIGRATE && log[0].page == kTarget &&
               !log[0].quarantined,
           "%s: log entry code %u source %u page %#llx quarantined %d, expected JOB_TIMEOUT from the migration "
           "engine for page %#llx, not quarantined",
           name, log[0].code, log[0].source, (unsigned long long)log[0].page, log[0].quarantined,
           (unsigned long long)kTarget);
  TB_CHECK(counters[MTC_CNT_RETIRED] == 0 && free_after == free_before, "%s: RETIRED %u and FREE_FRAMES %u after %u, "
           "although every frame write answered OKAY",
           name, counters[MTC_CNT_RETIRED], free_after, free_before);

  // The page kept its state
  uint32_t status = bench.command(MTC_OP_FLUSH);
  TB_CHECK(!(status & MTC_CMD_STATUS_ERROR), "%s: FLUSH ended with an error (CMD_STATUS %#x)", name, status);
  SecdedResult entry = secded_decode(bench.read_raw_entry(kTarget));
  EntryFields after = unpack_fields(entry.corrected);
  TB_CHECK(entry.kind == SecdedResult::kClean && after.state == (far_page ? kFar : kZero),
           "%s: page %#llx is %s after its job timed out, expected %s", name, (unsigned long long)kTarget,
           state_name(after.state), far_page ? "FAR" : "ZERO");
  if (far_page)
    TB_CHECK(after.sector == before.sector && after.length == before.length && after.crc == before.crc,
             "%s: the FAR entry of page %#llx changed its location", name, (unsigned long long)kTarget);

  // Reads return the old content, and with the stall gone the same write completes
  bench.near.faults.clear();
  bench.apb_write(MTC_JOB_TIMEOUT, MTC_JOB_TIMEOUT_RESET);
  info.may_error = false;
  bench.host.push(line_read(2, kTarget, 0, 64));
  bench.drain();
  auto again = line_write(bench.rng, 3, kTarget, 10, 1);
  bench.host.push(again);
  bench.drain();
  TB_CHECK(again->bresp == kOkay, "%s: the write after the stall answered %u", name, again->bresp);
  bench.host.push(line_read(4, kTarget, 0, 64));
  bench.drain();
  expect_clean_log(bench, name);
  print_stats(bench, name);
  bench.audit();
}

}  // namespace

TOP_TEST(zero_fill_timeout_short) { timed_out_write(bench, false, Stall::kShortTimeout, "zero_fill_timeout_short"); }

TOP_TEST(zero_fill_timeout_slow_near) {
  timed_out_write(bench, false, Stall::kSlowFrameWrites, "zero_fill_timeout_slow_near");
}

TOP_TEST(write_promotion_timeout_short) {
  timed_out_write(bench, true, Stall::kShortTimeout, "write_promotion_timeout_short");
}

TOP_TEST(write_promotion_timeout_slow_near) {
  timed_out_write(bench, true, Stall::kSlowFrameWrites, "write_promotion_timeout_slow_near");
}
