// Random host traffic with scarce frames and migration running, cut by a planned reset
#include <algorithm>

#include "mtc_regs.h"
#include "races.h"

namespace {

constexpr uint32_t kWriteWait = 4000;

enum Group { kNearGroup, kFarGroup, kZeroGroup, kGroups };

std::string describe(const HostTxn& txn) {
  char text[160];
  snprintf(text, sizeof text, "%s ID %#x page %#llx lines %u-%u (%u beats)", txn.write ? "write" : "read", txn.id,
           (unsigned long long)txn.page(), txn.first_line(), txn.last_line(), txn.len + 1);
  return text;
}

bool answered_slverr(const HostTxn& txn) {
  if (txn.write) return txn.bresp == kSlverr;
  for (size_t beat = 0; beat < txn.rresp.size(); beat++)
    if (txn.rresp[beat] != kSlverr || !txn.rpoison[beat]) return false;
  return true;
}

bool any_error(const HostTxn& txn) { return txn.write ? txn.bresp != kOkay : txn.poisoned_beats() > 0; }

}  // namespace

// Reads and writes of up to +max_lines lines over NEAR, FAR and ZERO pages while the sweep demotes and promotes
// with every frame in use, then ENABLE is cleared at a random point of the traffic. Every request accepted before
// that must answer, and JOBS_BUSY must clear, within one WRITE_WAIT_TIMEOUT and one JOB_TIMEOUT. The rest of the
// planned reset follows, and every page must read back after the restore.
TOP_TEST(planned_reset_traffic) {
  const char* name = "planned_reset_traffic";
  Layout& layout = bench.model.layout;
  Rng& rng = bench.rng;
  const unsigned max_lines = unsigned(bench.args.num("max_lines", kLinesPerPage));
  layout.page_count = 256;
  layout.frame_count = rng.range(16, 32);
  const unsigned frames = unsigned(layout.frame_count);
  bench.clear_table();

  // Every frame held by a NEAR page, twice as many FAR pages and as many ZERO pages, spread over the table
  std::vector<uint64_t> order;
  for (uint64_t page = 0; page < layout.page_count; page++) order.push_back(page);
  for (size_t i = order.size() - 1; i > 0; i--) std::swap(order[i], order[rng.below(unsigned(i + 1))]);
  order.resize(4 * frames);
  auto contents = compressible_corpus(16, 0, 2800);
  std::vector<uint64_t> groups[kGroups];
  for (unsigned i = 0; i < order.size(); i++) {
    uint64_t page = order[i];
    if (i < frames) {
      bench.preload_near(page, contents[i % contents.size()]);
      groups[kNearGroup].push_back(page);
    } else if (i < 3 * frames) {
      bench.preload_far(page, contents[i % contents.size()]);
      groups[kFarGroup].push_back(page);
    } else {
      bench.preload_zero(page);
      groups[kZeroGroup].push_back(page);
    }
    // A write that waits longer than WRITE_WAIT_TIMEOUT for a frame answers SLVERR and writes nothing
    bench.model.page(page).write_may_fail = true;
  }

  start_frames_in_use(bench);
  const uint32_t low = rng.range(1, 3);
  set_policy(bench, low, low + rng.below(3), 0, 0x100000, 0x100000);
  bench.apb_write(MTC_WRITE_WAIT_TIMEOUT, kWriteWait);
  // JOB_TIMEOUT is cut to 2,000 so that the step 2 bound stays near one WRITE_WAIT_TIMEOUT. No job of this
  // traffic comes near it, and the log check below would catch one that did.
  const uint32_t job_wait = uint32_t(bench.args.num("job_timeout", 2000));
  bench.apb_write(MTC_JOB_TIMEOUT, job_wait);
  bench.enable(true, true);
  // AWs go out as soon as a tracker can take them, and the ready signals never wait for a request
  bench.host.config.max_w_ahead = bench.host.config.max_writes;
  bench.watchdog_cycles = 8 * uint64_t(kWriteWait) + job_wait;

  std::vector<HostTxnPtr> sent;
  unsigned open_reads = 0, open_writes = 0;
  auto push = [&](const HostTxnPtr& txn) {
    (txn->write ? open_writes : open_reads)++;
    txn->on_done = [&](HostTxn& done) { (done.write ? open_writes : open_reads)--; };
    sent.push_back(txn);
    bench.host.push(txn);
  };

  // Phases with their own number of open requests and their own share of cold pages
  TrafficOptions options;
  options.write_percent = 50;
  const uint64_t step1_at = bench.cycle + bench.args.num("cycles", rng.range(20000, 60000));
  while (bench.cycle < step1_at) {
    const uint64_t phase_end = std::min<uint64_t>(step1_at, bench.cycle + rng.range(1000, 5000));
    const unsigned read_cap = rng.range(4, 24), write_cap = rng.range(2, 16), cold = rng.range(10, 60);
    while (bench.cycle < phase_end) {
      while (open_reads < read_cap || open_writes < write_cap) {
        Group group = rng.chance(cold) ? (rng.chance(50) ? kFarGroup : kZeroGroup) : kNearGroup;
        auto& pages = groups[group];
        options.write_percent = open_reads >= read_cap ? 100 : open_writes >= write_cap ? 0 : 50;
        push(bounded_txn(rng, pages[rng.below(unsigned(pages.size()))], options, max_lines));
      }
      bench.step();
    }
  }

  // Step 1. The model goes on treating the block as enabled, because a request accepted before this may still
  // complete, and it may also answer SLVERR or poison from now on. The later requests are checked below.
  const unsigned demoted = read_counter(bench, MTC_CNT_DEMOTION), promoted = read_counter(bench, MTC_CNT_PROMOTION);
  for (uint64_t page : order) {
    bench.model.page(page).may_error = true;
    bench.model.page(page).quarantine_on_error = false;
  }
  bench.apb_write(MTC_CTRL, 0);
  const uint64_t step1 = bench.cycle;

  std::vector<HostTxnPtr> before, after;
  uint64_t beats = 0;
  unsigned writes_open = 0;
  for (auto& txn : sent) {
    if (txn->done) continue;
    if (!txn->accepted || txn->accept_cycle >= step1) {
      after.push_back(txn);
      continue;
    }
    before.push_back(txn);
    beats += txn->len + 1 - (txn->write ? txn->beats_sent : txn->beats_seen);
    writes_open += txn->write;
  }

  // Step 2: a WRITE_WAIT_TIMEOUT of frame wait from AW, a JOB_TIMEOUT of job after it, a cycle a beat, 1,000 of slack
  const uint64_t bound = kWriteWait + job_wait + beats + 1000;
  bench.run_until(
      [&] { return std::all_of(before.begin(), before.end(), [](const HostTxnPtr& txn) { return txn->done; }); },
      8 * uint64_t(kWriteWait) + job_wait, "the requests accepted before step 1 to answer");
  const HostTxn* last = nullptr;
  unsigned failed = 0;
  for (auto& txn : before) {
    if (!last || txn->done_cycle > last->done_cycle) last = txn.get();
    failed += any_error(*txn);
  }
  wait_jobs_idle(bench, 8 * uint64_t(kWriteWait) + job_wait);
  const uint64_t step2 = bench.cycle - step1;

  tb_note("%s: %u frames, DEMOTION %u PROMOTION %u before step 1, %zu requests open at step 1 (%u writes, %llu "
          "beats to move), %u answered SLVERR or poison, %zu accepted later",
          name, frames, demoted, promoted, before.size(), writes_open, (unsigned long long)beats, failed,
          after.size());
  if (last)
    tb_note("%s: last answer %s, %llu cycles after its AW and %llu after step 1", name, describe(*last).c_str(),
            (unsigned long long)(last->done_cycle - last->accept_cycle),
            (unsigned long long)(last->done_cycle - step1));
  tb_note("%s: step 2 took %llu cycles, bound %llu (WRITE_WAIT_TIMEOUT %u, JOB_TIMEOUT %u)", name,
          (unsigned long long)step2, (unsigned long long)bound, kWriteWait, job_wait);
  TB_CHECK(step2 <= bound, "%s: step 2 took %llu cycles, bound %llu, last answer %s", name, (unsigned long long)step2,
           (unsigned long long)bound, last ? describe(*last).c_str() : "none");

  // Requests accepted after step 1 answer SLVERR whatever their page
  bench.drain(8 * uint64_t(kWriteWait));
  for (auto& txn : after)
    TB_CHECK(answered_slverr(*txn), "%s: %s accepted %llu cycles after step 1 did not answer SLVERR", name,
             describe(*txn).c_str(), (unsigned long long)(txn->accept_cycle - step1));
  bench.enable(false);

  // Steps 3 to 5
  uint32_t status = bench.command(MTC_OP_FLUSH);
  TB_CHECK(!(status & MTC_CMD_STATUS_ERROR), "%s: FLUSH ended with an error (CMD_STATUS %#x)", name, status);
  status = bench.command(MTC_OP_SAVE);
  TB_CHECK(!(status & MTC_CMD_STATUS_ERROR), "%s: SAVE after step 2 ended with an error (CMD_STATUS %#x)", name,
           status);
  expect_log_codes(bench, name, {MTC_ERR_CAPACITY});
  const uint32_t free_saved = check_saved_allocator(bench, name);
  bench.reset();
  bench.run(2);
  bench.program_layout();
  status = bench.command(MTC_OP_RESTORE);
  TB_CHECK(!(status & MTC_CMD_STATUS_ERROR), "%s: RESTORE ended with an error (CMD_STATUS %#x)", name, status);
  bench.enable(true);
  TB_CHECK(bench.apb_read(MTC_FREE_FRAMES) == free_saved, "%s: FREE_FRAMES %u after the restore, %u at the save",
           name, bench.apb_read(MTC_FREE_FRAMES), free_saved);

  // Every page reads back with the last data written, a failed write's lines either way
  for (uint64_t page : order) {
    bench.model.page(page).may_error = false;
    for (unsigned first = 0; first < kLinesPerPage; first += max_lines)
      bench.host.push(line_read(uint8_t(page & 15), page, first, std::min(max_lines, kLinesPerPage - first)));
  }
  bench.drain(400000);
  expect_clean_log(bench, name);
  print_stats(bench, name);
  bench.audit();
}
