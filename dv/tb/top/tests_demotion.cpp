#include <algorithm>
#include <cstdio>
#include <map>
#include <set>

#include "Vmtc_top.h"
#include "mtc_regs.h"
#include "races.h"

namespace {

constexpr unsigned kSourceMigrate = 3;
constexpr unsigned kBackgroundBit = 4;

uint32_t demotion_outcomes(Bench& bench) {
  return read_counter(bench, MTC_CNT_DEMOTION) + read_counter(bench, MTC_CNT_INCOMPRESSIBLE) +
         read_counter(bench, MTC_CNT_ABORT) + read_counter(bench, MTC_CNT_EMPTY_RING) +
         read_counter(bench, MTC_CNT_ZERO_PAGE);
}

// Two demotions on the compressor while far AWREADY is held low
struct Handover {
  Bench& bench;
  FrameReads reads;
  uint64_t pages = 8;

  explicit Handover(Bench& b) : bench(b) {}

  void setup() {
    Layout& l = bench.model.layout;
    l.page_count = 128;
    l.frame_count = 64;
    bench.clear_table();
    auto contents = compressible_corpus(unsigned(pages), 0, 2400);
    for (uint64_t page = 0; page < pages; page++) reads.page_of_frame[bench.preload_near(page, contents[page])] = page;
    bench.start();
    reads.attach(bench);
  }

  void begin() {
    set_policy(bench, uint32_t(bench.model.layout.frame_count + 1), uint32_t(bench.model.layout.frame_count + 1), 0,
               0x100000, 0x100000);
    bench.enable(true, true);
    bench.run_until([&] { return !reads.order.empty(); }, 20000, "the first demotion frame read");
    bench.far.hold_aw = true;
    tb_note("handover: first frame read of page %llu at cycle %llu, far AWREADY held from here",
            (unsigned long long)reads.order[0].first, (unsigned long long)reads.order[0].second);
    bench.run_until([&] { return reads.order.size() >= 2; }, 5000,
                    "the second demotion frame read while the first stream waits on far AW");
    TB_CHECK(reads.order[0].first != reads.order[1].first, "the same page was read twice");
  }

  uint64_t first() const { return reads.order[0].first; }
  uint64_t second() const { return reads.order[1].first; }
};

}  // namespace

// Demotions while the far tier holds AWREADY low for a long stretch
TOP_TEST(demote_far_stall) {
  Layout& l = bench.model.layout;
  l.page_count = 128;
  l.frame_count = 64;
  bench.clear_table();
  // Pages well inside 7 sectors, so the block's own compressor does not mark any incompressible
  auto contents = compressible_corpus(16, 0, 2400);
  for (unsigned i = 0; i < 16; i++) bench.preload_near(i, contents[i]);
  bench.start();

  // Per job slot: first frame read, first line in, first far AWVALID, last far B
  struct Job {
    unsigned slot;
    uint64_t read = 0, first_line = 0, stream_valid = 0, last_b = 0;
    bool queued = false;  // its AWVALID waited behind another far AW
  };
  std::vector<Job> jobs;
  int current[4] = {-1, -1, -1, -1};
  unsigned most_in_flight = 0;
  PortMonitor ports;
  ports.on_burst = [&](const PortBurst& burst) {
    if (burst.frame_read() && burst.background() && burst.addr % 4096 == 0) {
      current[burst.slot()] = int(jobs.size());
      jobs.push_back(Job{burst.slot(), burst.cycle});
      unsigned in_flight = 0;
      for (auto& job : jobs) in_flight += !job.last_b;
      most_in_flight = std::max(most_in_flight, in_flight);
    } else if (burst.far && burst.write && burst.background()) {
      int index = current[burst.slot()];
      if (index >= 0 && !jobs[size_t(index)].stream_valid) jobs[size_t(index)].stream_valid = burst.cycle;
    }
  };
  bench.near.on_first_r = [&](uint8_t id, uint64_t addr, uint64_t) {
    if ((id >> 6) != kSourceMigrate || ((id >> 4) & 3) != 1 || addr % 4096) return;
    int index = current[id & 3];
    if (index >= 0 && !jobs[size_t(index)].first_line) jobs[size_t(index)].first_line = tb_cycle();
  };
  ports.attach(bench);

  // Far B by slot, from the B channel itself
  auto sample_b = bench.on_cycle;
  bench.on_cycle = [&] {
    sample_b();
    Vmtc_top* t = bench.top;
    if (t->far_bvalid_i && t->far_bready_o && (t->far_bid_i & kBackgroundBit)) {
      int index = current[t->far_bid_i & 3];
      if (index >= 0) jobs[size_t(index)].last_b = bench.cycle;
    }
    for (auto& job : jobs)
      if (job.first_line && !job.stream_valid && ports.far_aw_waiting) job.queued = true;
  };

  set_policy(bench, uint32_t(l.frame_count + 1), uint32_t(l.frame_count + 1), 0, 0x100000, 0x100000);
  bench.enable(true, true);
  bench.run_until([&] { return !jobs.empty(); }, 20000, "the first demotion frame read");
  const uint64_t stall = bench.args.num("stall", 3000);
  bench.far.hold_aw = true;
  uint64_t stall_start = bench.cycle;
  bench.run(stall);
  bench.far.hold_aw = false;
  uint64_t stall_end = bench.cycle;
  uint64_t start = bench.cycle;
  auto outcomes = [&] { return read_counter(bench, MTC_CNT_DEMOTION) + read_counter(bench, MTC_CNT_INCOMPRESSIBLE); };
  while (outcomes() < 16 && bench.cycle - start < 60000) bench.run(500);
  quiesce(bench);

  auto counters = bench.read_counters();
  const uint64_t timeout = job_timeout(bench);
  std::string text;
  std::vector<uint64_t> page_times;
  unsigned measured = 0;
  for (size_t i = 0; i < jobs.size(); i++) {
    auto& job = jobs[i];
    char part[160];
    std::snprintf(part, sizeof part, " [%zu slot %u read %lld line +%lld AWVALID +%lld%s B +%lld]", i, job.slot,
                  (long long)(job.read - stall_start),
                  job.first_line ? (long long)(job.first_line - job.read) : -1LL,
                  job.stream_valid ? (long long)(job.stream_valid - job.first_line) : -1LL, job.queued ? " queued" : "",
                  job.last_b ? (long long)(job.last_b - job.read) : -1LL);
    if (i < 8) text += part;
    if (job.first_line && job.stream_valid && !job.queued) {
      page_times.push_back(job.stream_valid - job.first_line);
      measured++;
    }
  }
  tb_note("demote_far_stall: far AWREADY low for %llu cycles from the first frame read, jobs (cycles from the "
          "stall start, then from the read and the first line):%s",
          (unsigned long long)(stall_end - stall_start), text.c_str());
  tb_note("demote_far_stall: compressor page time seen at the ports (first frame line to the stream's first far "
          "AWVALID, %u jobs not queued behind another AW): median %llu max %llu, against 568 plus the commit path; "
          "at most %u demotions between frame read and last far B",
          measured, (unsigned long long)median(page_times), (unsigned long long)largest(page_times), most_in_flight);
  tb_note("demote_far_stall: DEMOTION %u ABORT %u EMPTY_RING %u JOB_TIMEOUT %u FAR_SLVERR %u",
          counters[MTC_CNT_DEMOTION], counters[MTC_CNT_ABORT], counters[MTC_CNT_EMPTY_RING],
          counters[MTC_CNT_JOB_TIMEOUT], counters[MTC_CNT_FAR_SLVERR]);
  unsigned stalled = 0, unwritten = 0;
  for (auto& job : jobs) {
    stalled += job.read < stall_end;
    if (!job.last_b) {
      unwritten++;
      continue;
    }
    TB_CHECK(job.last_b - job.read <= timeout, "demotion in slot %u took %llu cycles from its frame read to its "
             "last far B, JOB_TIMEOUT is %llu",
             job.slot, (unsigned long long)(job.last_b - job.read), (unsigned long long)timeout);
  }
  // A finished stream waits in its output half while the next page packs into the other one
  TB_CHECK(stalled >= 2, "only %u demotion started in %llu cycles of far AWREADY low with %u pages still NEAR, so a "
           "slow far port held the compressor",
           stalled, (unsigned long long)stall, 16 - stalled);
  TB_CHECK(unwritten <= counters[MTC_CNT_INCOMPRESSIBLE], "%u demotions never finished their far writes, "
           "INCOMPRESSIBLE %u", unwritten, counters[MTC_CNT_INCOMPRESSIBLE]);
  TB_CHECK(counters[MTC_CNT_JOB_TIMEOUT] == 0, "JOB_TIMEOUT %u", counters[MTC_CNT_JOB_TIMEOUT]);
  TB_CHECK(counters[MTC_CNT_DEMOTION] + counters[MTC_CNT_INCOMPRESSIBLE] == 16,
           "DEMOTION %u INCOMPRESSIBLE %u for 16 compressible pages", counters[MTC_CNT_DEMOTION],
           counters[MTC_CNT_INCOMPRESSIBLE]);
  expect_clean_log(bench, "demote_far_stall");
  bench.on_cycle = nullptr;
  bench.near.on_first_r = nullptr;
  bench.audit();
  for (uint64_t page = 0; page < 16; page++) bench.host.push(line_read(uint8_t(page), page, 0, 64));
  bench.drain();
  print_stats(bench, "demote_far_stall");
}

// A host write to the page behind the first demotion
TOP_TEST(demote_overlap_write) {
  Handover handover(bench);
  handover.setup();
  handover.begin();
  const uint64_t hold_start = handover.reads.order[0].second;
  bench.run(bench.args.num("write_delay", 0));
  uint64_t target = handover.second();
  bench.host.push(line_write(bench.rng, 3, target, 5, 2));
  uint64_t hold = bench.args.num("stall", 3000);
  if (bench.cycle < hold_start + hold) bench.run(hold_start + hold - bench.cycle);
  uint32_t aborts_held = read_counter(bench, MTC_CNT_ABORT);
  uint32_t commits_held = read_counter(bench, MTC_CNT_DEMOTION);
  bench.far.hold_aw = false;
  bench.run_until([&] { return read_counter(bench, MTC_CNT_DEMOTION) > 0; }, 20000, "the first demotion to commit");
  quiesce(bench);

  auto counters = bench.read_counters();
  tb_note("demote_overlap_write: first page %llu, second page %llu written %llu cycles after its frame read; "
          "while held ABORT %u DEMOTION %u, at the end ABORT %u DEMOTION %u",
          (unsigned long long)handover.first(), (unsigned long long)target,
          (unsigned long long)bench.args.num("write_delay", 0), aborts_held, commits_held, counters[MTC_CNT_ABORT],
          counters[MTC_CNT_DEMOTION]);
  TB_CHECK(commits_held == 0, "%u demotions committed while far AWREADY was low", commits_held);
  TB_CHECK(counters[MTC_CNT_ABORT] >= 1, "the written page behind the first demotion was never aborted");
  TB_CHECK(counters[MTC_CNT_JOB_TIMEOUT] == 0, "JOB_TIMEOUT %u", counters[MTC_CNT_JOB_TIMEOUT]);
  TableView table = flushed_table(bench);
  TB_CHECK(table.entries.at(handover.first()).state == kFar, "first page is %s, expected FAR",
           state_name(table.entries.at(handover.first()).state));
  expect_log_pages(bench, "demote_overlap_write", {});
  bench.audit();
  read_back(bench, handover.pages);
  bench.audit();
  print_stats(bench, "demote_overlap_write");
}

// A near SLVERR on the second frame read while the first stream waits
TOP_TEST(demote_overlap_near_slverr) {
  Handover handover(bench);
  handover.setup();
  bool injected = false;
  uint64_t injected_page = ~0ULL;
  const Layout& l = bench.model.layout;
  bench.near.on_read_beat = [&](uint8_t id, uint64_t beat_addr, bool, std::vector<uint8_t>&, unsigned& resp) {
    if (injected || !is_frame_read(id) || handover.reads.order.size() != 2) return;
    uint64_t frame = (beat_addr - l.frame_base) / 4096;
    auto found = handover.reads.page_of_frame.find(frame);
    if (found == handover.reads.page_of_frame.end() || found->second != handover.second()) return;
    if ((beat_addr % 4096) / 64 != 20) return;
    resp = kSlverr;
    injected = true;
    injected_page = found->second;
  };
  handover.begin();
  const uint64_t hold_start = handover.reads.order[0].second;
  bench.run_until([&] { return injected; }, 3000, "the injected SLVERR on the second frame read");
  bench.run_until([&] { return read_counter(bench, MTC_CNT_NEAR_SLVERR) > 0; }, 2000,
                  "the second demotion to end with its near SLVERR while the first waits");
  uint64_t ended = bench.cycle;
  uint64_t hold = bench.args.num("stall", 3000);
  if (bench.cycle < hold_start + hold) bench.run(hold_start + hold - bench.cycle);
  uint32_t commits_held = read_counter(bench, MTC_CNT_DEMOTION);
  bench.far.hold_aw = false;
  bench.near.on_read_beat = nullptr;
  bench.run_until([&] { return read_counter(bench, MTC_CNT_DEMOTION) >= 2; }, 30000,
                  "the first demotion and one after it to commit once far AW is released");
  quiesce(bench);

  auto counters = bench.read_counters();
  tb_note("demote_overlap_near_slverr: first page %llu, SLVERR on page %llu, ended %llu cycles after the hold began; "
          "DEMOTION %u NEAR_SLVERR %u ABORT %u",
          (unsigned long long)handover.first(), (unsigned long long)injected_page,
          (unsigned long long)(ended - hold_start), counters[MTC_CNT_DEMOTION], counters[MTC_CNT_NEAR_SLVERR],
          counters[MTC_CNT_ABORT]);
  TB_CHECK(commits_held == 0, "%u demotions committed while far AWREADY was low", commits_held);
  TB_CHECK(counters[MTC_CNT_NEAR_SLVERR] == 1, "NEAR_SLVERR %u for one injected fault", counters[MTC_CNT_NEAR_SLVERR]);
  TB_CHECK(counters[MTC_CNT_JOB_TIMEOUT] == 0, "JOB_TIMEOUT %u", counters[MTC_CNT_JOB_TIMEOUT]);
  TableView table = flushed_table(bench);
  TB_CHECK(table.entries.at(handover.first()).state == kFar, "first page is %s, expected FAR",
           state_name(table.entries.at(handover.first()).state));
  expect_log_pages(bench, "demote_overlap_near_slverr", {{MTC_ERR_NEAR_SLVERR, injected_page}});
  bench.audit();
  read_back(bench, handover.pages);
  bench.audit();
  print_stats(bench, "demote_overlap_near_slverr");
}

// The watchdog of each demotion while far AWREADY stays low
TOP_TEST(demote_overlap_watchdog) {
  Handover handover(bench);
  handover.setup();
  const uint32_t timeout = uint32_t(bench.args.num("timeout", 1500));
  bench.apb_write(MTC_JOB_TIMEOUT, timeout);
  handover.begin();
  const uint64_t first_grant = handover.reads.order[0].second;
  const uint64_t second_grant = handover.reads.order[1].second;
  tb_note("demote_overlap_watchdog: first frame read of page %llu at cycle %llu, second of page %llu at %llu, "
          "JOB_TIMEOUT %u",
          (unsigned long long)handover.first(), (unsigned long long)first_grant, (unsigned long long)handover.second(),
          (unsigned long long)second_grant, timeout);

  // Poll the log for the two watchdog reports
  std::map<uint64_t, uint64_t> reported;
  std::vector<Bench::LogEntry> entries;
  uint64_t hold = bench.args.num("stall", 4 * uint64_t(timeout));
  while (bench.cycle < first_grant + hold) {
    bench.run(50);
    for (auto& entry : bench.pop_log()) {
      tb_note("demote_overlap_watchdog: log code %u page %#llx at %llu cycles after the first grant", entry.code,
              (unsigned long long)entry.page, (unsigned long long)(bench.cycle - first_grant));
      entries.push_back(entry);
      if (entry.code == MTC_ERR_JOB_TIMEOUT && !reported.count(entry.page)) reported[entry.page] = bench.cycle;
    }
  }
  // With +write_slverr=1 the first far write after the hold answers SLVERR,
  // which is the burst the first demotion left behind
  const bool write_slverr = bench.args.num("write_slverr", 0) != 0;
  if (write_slverr) {
    MemFault fault;
    fault.on_read = false;
    fault.on_write = true;
    fault.low = 0;
    fault.high = ~0ULL;
    fault.count = 1;
    bench.far.faults.push_back(fault);
  }
  bench.far.hold_aw = false;
  bench.run_until([&] { return read_counter(bench, MTC_CNT_DEMOTION) > 0; }, 30000,
                  "a demotion to commit once far AW is released");
  quiesce(bench);
  for (auto& entry : bench.pop_log()) entries.push_back(entry);

  auto counters = bench.read_counters();
  auto seen = [&](uint64_t page) {
    auto found = reported.find(page);
    return found == reported.end() ? -1LL : (long long)found->second;
  };
  tb_note("demote_overlap_watchdog: JOB_TIMEOUT %u cycles, far AW held %llu cycles; first page %llu granted at 0, "
          "reported at %lld; second page %llu granted at %llu, reported at %lld; JOB_TIMEOUT %u DEMOTION %u, "
          "%zu log entries",
          timeout, (unsigned long long)hold, (unsigned long long)handover.first(),
          seen(handover.first()) < 0 ? -1LL : seen(handover.first()) - (long long)first_grant,
          (unsigned long long)handover.second(), (unsigned long long)(second_grant - first_grant),
          seen(handover.second()) < 0 ? -1LL : seen(handover.second()) - (long long)first_grant,
          counters[MTC_CNT_JOB_TIMEOUT], counters[MTC_CNT_DEMOTION], entries.size());
  for (uint64_t page : {handover.first(), handover.second()}) {
    uint64_t grant = page == handover.first() ? first_grant : second_grant;
    TB_CHECK(reported.count(page), "no JOB_TIMEOUT report for page %llu while far AW was held",
             (unsigned long long)page);
    if (reported.count(page))
      TB_CHECK(reported[page] <= grant + timeout + 400, "page %llu reported its watchdog %llu cycles after its grant",
               (unsigned long long)page, (unsigned long long)(reported[page] - grant));
  }
  unsigned retired = 0;
  for (auto& entry : entries) {
    bool expected_retire = write_slverr && entry.code == MTC_ERR_RETIRED && entry.page == handover.first();
    if (expected_retire) retired++;
    TB_CHECK((entry.code == MTC_ERR_JOB_TIMEOUT || expected_retire) && !entry.quarantined,
             "log code %u page %#llx quarantined %d", entry.code, (unsigned long long)entry.page, entry.quarantined);
  }
  // The slot left behind is freed after an OKAY B and retired after a SLVERR
  TB_CHECK(retired == (write_slverr ? 1u : 0u), "%u retire reports for the first page's slot", retired);
  TB_CHECK(counters[MTC_CNT_RETIRED] == retired, "RETIRED counter %u, %u retire reports", counters[MTC_CNT_RETIRED],
           retired);
  bench.audit();
  read_back(bench, handover.pages);
  bench.audit();
  print_stats(bench, "demote_overlap_watchdog");
}

// Reset while two demotions share the compressor, then the block is brought back
TOP_TEST(demote_overlap_reset) {
  Handover handover(bench);
  handover.setup();
  handover.begin();
  bench.run(bench.args.num("reset_delay", 300));
  bench.strict_reset = true;
  bench.reset(5);
  bench.model.forget_history();
  bench.far.hold_aw = false;
  bench.near.on_ar = nullptr;

  bench.frames_used = 0;
  for (auto& used : bench.slots_used) used = 0;
  Handover again(bench);
  again.setup();
  set_policy(bench, uint32_t(bench.model.layout.frame_count + 1), uint32_t(bench.model.layout.frame_count + 1), 0,
             0x100000, 0x100000);
  bench.enable(true, true);
  bench.run_until([&] { return demotion_outcomes(bench) >= again.pages; }, 60000, "every page to be demoted after the reset");
  quiesce(bench);
  auto counters = bench.read_counters();
  tb_note("demote_overlap_reset: reset %llu cycles after the second frame read; afterwards DEMOTION %u "
          "INCOMPRESSIBLE %u ABORT %u",
          (unsigned long long)bench.args.num("reset_delay", 300), counters[MTC_CNT_DEMOTION],
          counters[MTC_CNT_INCOMPRESSIBLE], counters[MTC_CNT_ABORT]);
  TB_CHECK(counters[MTC_CNT_DEMOTION] == again.pages, "DEMOTION %u of %llu packable pages after the reset",
           counters[MTC_CNT_DEMOTION], (unsigned long long)again.pages);
  expect_log_pages(bench, "demote_overlap_reset", {});
  bench.audit();
  read_back(bench, again.pages);
  bench.audit();
  print_stats(bench, "demote_overlap_reset");
}

// Zero and incompressible pages, whose pages end in a late abort, on the compressor while a compressible page's
// result waits for far AWREADY in the other output half
TOP_TEST(late_abort_held_result) {
  Layout& l = bench.model.layout;
  l.page_count = 128;
  l.frame_count = 64;
  bench.clear_table();
  auto packable = compressible_corpus(4, 0, 2400);
  std::vector<std::shared_ptr<PageBytes>> contents = {packable[0], std::make_shared<PageBytes>(),
                                                      headed_page(bench.rng, 4096), packable[1],
                                                      std::make_shared<PageBytes>(), headed_page(bench.rng, 4096),
                                                      packable[2], packable[3]};
  FrameReads reads;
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
  tb_note("late_abort_held_result: while far AW was held %zu frame reads, %u outcomes, DEMOTION %u; at the "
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
    expect_log_codes(bench, "late_abort_held_result", {MTC_ERR_JOB_TIMEOUT});
  } else {
    expect_log_codes(bench, "late_abort_held_result", {});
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
  print_stats(bench, "late_abort_held_result");
}

// Demotions that gave up their far burst keep their job slots while far AWREADY is low. One slot must stay free
// for demand jobs, so a far read and a zero fill still finish during the stall.
TOP_TEST(demand_slot_far_stall) {
  Layout& l = bench.model.layout;
  l.page_count = 256;
  l.frame_count = 64;
  bench.clear_table();
  const uint64_t near_pages = 12;
  FrameReads reads;
  auto contents = compressible_corpus(unsigned(near_pages), 0, 2400);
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
  tb_note("demand_slot_far_stall: JOB_TIMEOUT %u, far AWREADY low for %llu cycles; demand requests by "
          "checkpoint:%s",
          timeout, (unsigned long long)hold, text.c_str());
  tb_note("demand_slot_far_stall: demotion frame reads (page@cycle after the hold began):%s", order.c_str());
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
  expect_log_codes(bench, "demand_slot_far_stall", allowed);
  auto counters = bench.read_counters();
  TB_CHECK(counters[MTC_CNT_RETIRED] == 0 && counters[MTC_CNT_ALLOC_FAULT] == 0, "RETIRED %u ALLOC_FAULT %u",
           counters[MTC_CNT_RETIRED], counters[MTC_CNT_ALLOC_FAULT]);
  bench.near.on_ar = nullptr;
  bench.audit();
  for (uint64_t page = 0; page < near_pages; page++) bench.host.push(line_read(uint8_t(page & 15), page, 0, 64));
  for (unsigned i = 0; i < checkpoints.size(); i++) bench.host.push(line_read(uint8_t(i), far_first + i, 0, 64));
  bench.drain(200000);
  bench.audit();
  print_stats(bench, "demand_slot_far_stall");
}
