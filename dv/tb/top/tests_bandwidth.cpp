#include <algorithm>
#include <map>
#include <set>

#include "Vmtc_top.h"
#include "mtc_regs.h"
#include "races.h"

namespace {

constexpr unsigned kSourceMigrate = 3;
constexpr unsigned kBackgroundBit = 4;
constexpr uint64_t kStreamBound = 1200;
constexpr uint32_t kAdmitBytes = 7680;

// Background bursts at the memory ports, seen in the cycle their VALID is first asserted
struct BackgroundWatch {
  uint64_t bursts = 0;
  uint64_t last_cycle = 0;
  bool pending[4] = {};
  std::function<void(uint64_t addr)> on_far_read;

  void channel(Bench& bench, unsigned index, bool valid, bool ready, bool background, uint64_t addr) {
    if (valid && !pending[index] && background) {
      bursts++;
      last_cycle = bench.cycle;
      if (index == 2 && on_far_read) on_far_read(addr);
    }
    pending[index] = valid && !ready;
  }

  void attach(Bench& bench) {
    bench.on_cycle = [this, &bench] {
      Vmtc_top* t = bench.top;
      auto near_background = [](unsigned id) { return (id >> 6) == kSourceMigrate && (id & kBackgroundBit); };
      channel(bench, 0, t->near_arvalid_o, t->near_arready_i, near_background(t->near_arid_o), t->near_araddr_o);
      channel(bench, 1, t->near_awvalid_o, t->near_awready_i, near_background(t->near_awid_o), t->near_awaddr_o);
      channel(bench, 2, t->far_arvalid_o, t->far_arready_i, t->far_arid_o & kBackgroundBit, t->far_araddr_o);
      channel(bench, 3, t->far_awvalid_o, t->far_awready_i, t->far_awid_o & kBackgroundBit, t->far_awaddr_o);
    };
  }
};

// With BW_BURST and BW_BYTES both at one admission, the sweep can start a job only when no reservation is open.
// A reservation that was never given back therefore stops every background job for good.
void expect_admission(Bench& bench, BackgroundWatch& watch, const char* after) {
  const Layout& l = bench.model.layout;
  quiesce(bench);
  set_policy(bench, uint32_t(l.frame_count + 1), uint32_t(l.frame_count + 1), 0, kAdmitBytes, kAdmitBytes);
  uint64_t bursts = watch.bursts;
  uint64_t start = bench.cycle;
  bench.enable(true, true);
  while (watch.bursts == bursts) {
    TB_CHECK(bench.cycle - start < 20000, "no background burst within 20,000 cycles of BW_BYTES = BW_BURST = 7,680 "
             "after %s, so a reservation was not given back",
             after);
    bench.run(50);
  }
  tb_note("reservation check after %s: first background burst %llu cycles after the sweep was enabled", after,
          (unsigned long long)(watch.last_cycle - start));
  quiesce(bench);
}

}  // namespace

// BW_BURST below one admission, then BW_BYTES 0, while the sweep promotes referenced pages
TOP_TEST(bw_lock_wait) {
  Layout& l = bench.model.layout;
  l.page_count = 256;
  l.frame_count = 128;
  bench.clear_table();
  preload_near_range(bench, 0, 8);
  auto contents = compressible_corpus(32);
  std::vector<uint64_t> first_group, second_group;
  for (unsigned i = 0; i < 16; i++) {
    bench.preload_far(100 + i, contents[i], i % 3 == 2);
    mark_referenced(bench, 100 + i);
    first_group.push_back(100 + i);
    bench.preload_far(140 + i, contents[16 + i], i % 3 == 2);
    mark_referenced(bench, 140 + i);
    second_group.push_back(140 + i);
  }
  bench.start();
  bench.host.config.rready_percent = 100;
  PortMonitor ports;
  ports.attach(bench);

  // A read may wait for the job that holds its page (JOB_TIMEOUT) and then runs its own stream. We allow
  // 400 cycles more for the lookups and the memory latency.
  const uint64_t bound = job_timeout(bench) + kStreamBound + 400;
  unsigned reads = 0, releases = 0;
  uint64_t slowest_read = 0, slowest_release = 0;
  auto visit = [&](const std::vector<uint64_t>& group, const char* phase) {
    for (size_t i = 0; i < group.size(); i++) {
      uint64_t page = group[i];
      if (i % 2 == 0) {
        uint64_t start = bench.cycle;
        bench.apb_write(MTC_CMD_PAGE, uint32_t(page));
        bench.apb_write(MTC_CMD, MTC_OP_RELEASE);
        uint32_t status = 0;
        for (;;) {
          status = bench.apb_read(MTC_CMD_STATUS);
          if (!(status & MTC_CMD_STATUS_BUSY) && (status & MTC_CMD_STATUS_DONE)) break;
          TB_CHECK(bench.cycle - start <= bound, "%s: RELEASE of page %llu still busy after %llu cycles (CMD_STATUS "
                   "%#x), bound %llu",
                   phase, (unsigned long long)page, (unsigned long long)(bench.cycle - start), status,
                   (unsigned long long)bound);
          bench.run(8);
        }
        TB_CHECK(!(status & MTC_CMD_STATUS_ERROR), "%s: RELEASE of page %llu ended with CMD_STATUS %#x", phase,
                 (unsigned long long)page, status);
        bench.model.release(page, bench.cycle);
        slowest_release = std::max(slowest_release, bench.cycle - start);
        releases++;
        continue;
      }
      auto read = line_read(uint8_t(page), page, 0, 64);
      bench.host.push(read);
      bench.host.last_progress = bench.cycle;
      uint64_t pushed = bench.cycle;
      while (!read->done) {
        TB_CHECK(bench.cycle - pushed <= bound, "%s: read of page %llu (accepted %s) has no last beat %llu cycles "
                 "after it was issued, bound %llu",
                 phase, (unsigned long long)page, read->accepted ? "at AR" : "not yet",
                 (unsigned long long)(bench.cycle - pushed), (unsigned long long)bound);
        bench.step();
      }
      uint64_t from = read->accept_cycle ? read->accept_cycle : pushed;
      TB_CHECK(read->done_cycle - from <= bound, "%s: read of page %llu took %llu cycles from AR, bound %llu", phase,
               (unsigned long long)page, (unsigned long long)(read->done_cycle - from), (unsigned long long)bound);
      slowest_read = std::max(slowest_read, read->done_cycle - from);
      reads++;
    }
  };

  // Reset values first, until the sweep has promoted two pages
  set_policy(bench, 0, 0, 100, MTC_BW_BYTES_RESET, MTC_BW_BURST_RESET);
  bench.enable(true, true);
  uint64_t start = bench.cycle;
  while (read_counter(bench, MTC_CNT_PROMOTION) < 2) {
    TB_CHECK(bench.cycle - start < 40000, "no background promotion at the reset values of the cap");
    bench.run(100);
  }

  // Phase 1: no admission is possible, and the sweep may hold pages of the first group
  bench.apb_write(MTC_BW_BURST, 4096);
  bench.run(3000);
  uint32_t promoted_before = read_counter(bench, MTC_CNT_PROMOTION);
  visit(first_group, "BW_BURST 4,096");
  tb_note("bw_lock_wait: BW_BURST 4,096: %u reads and %u releases, slowest read %llu and release %llu cycles "
          "(bound %llu), PROMOTION %u before the visits",
          reads, releases, (unsigned long long)slowest_read, (unsigned long long)slowest_release,
          (unsigned long long)bound, promoted_before);

  // Phase 2: admission resumes, then the rate drops to zero
  bench.apb_write(MTC_BW_BURST, MTC_BW_BURST_RESET);
  uint32_t promoted = read_counter(bench, MTC_CNT_PROMOTION);
  start = bench.cycle;
  while (read_counter(bench, MTC_CNT_PROMOTION) == promoted) {
    TB_CHECK(bench.cycle - start < 20000, "no background promotion after BW_BURST went back to %u",
             MTC_BW_BURST_RESET);
    bench.run(100);
  }
  bench.apb_write(MTC_BW_BYTES, 0);
  uint64_t zero_rate_cycle = bench.cycle;
  bench.run(6000);
  reads = releases = 0;
  slowest_read = slowest_release = 0;
  visit(second_group, "BW_BYTES 0");
  bench.run(4000);
  uint64_t after_zero = ports.background_bytes(zero_rate_cycle);
  tb_note("bw_lock_wait: BW_BYTES 0: %u reads and %u releases, slowest read %llu and release %llu cycles, %llu "
          "background bytes after the write (BW_BURST %u)",
          reads, releases, (unsigned long long)slowest_read, (unsigned long long)slowest_release,
          (unsigned long long)after_zero, MTC_BW_BURST_RESET);
  TB_CHECK(after_zero <= MTC_BW_BURST_RESET, "%llu background bytes after BW_BYTES was set to 0, BW_BURST is %u",
           (unsigned long long)after_zero, MTC_BW_BURST_RESET);

  quiesce(bench);
  auto counters = bench.read_counters();
  tb_note("bw_lock_wait: PROMOTION %u PREEMPT %u JOB_TIMEOUT %u", counters[MTC_CNT_PROMOTION],
          counters[MTC_CNT_PREEMPT], counters[MTC_CNT_JOB_TIMEOUT]);
  TB_CHECK(counters[MTC_CNT_JOB_TIMEOUT] == 0, "JOB_TIMEOUT %u", counters[MTC_CNT_JOB_TIMEOUT]);
  expect_clean_log(bench, "bw_lock_wait");
  bench.on_cycle = nullptr;
  print_stats(bench, "bw_lock_wait");
  bench.audit();
}

// BW_BURST cut below one admission while two admitted demotions hold their reservations. No further job
// may start while the depth stays below 7,680, and the two must finish.
TOP_TEST(bw_cut_under_jobs) {
  Layout& l = bench.model.layout;
  l.page_count = 256;
  l.frame_count = 64;
  bench.clear_table();
  auto contents = far_contents(24);
  for (unsigned i = 0; i < 24; i++) bench.preload_near(i, contents[i]);
  bench.start();

  // Demotion starts, one frame read at line 0 of its frame each
  std::vector<uint64_t> starts;
  bool pending = false;
  bench.on_cycle = [&] {
    Vmtc_top* t = bench.top;
    unsigned id = t->near_arid_o;
    bool frame_read = (id >> 6) == kSourceMigrate && ((id >> 4) & 3) == 1 && (id & kBackgroundBit);
    if (t->near_arvalid_o && !pending && frame_read && t->near_araddr_o % 4096 == 0) starts.push_back(bench.cycle);
    pending = t->near_arvalid_o && !t->near_arready_i;
  };

  // A full bucket, then the sweep, then the cut as soon as the first job reads its frame
  const uint32_t cut = uint32_t(bench.args.num("cut", 1024));
  set_policy(bench, uint32_t(l.frame_count + 1), uint32_t(l.frame_count + 1), 0, MTC_BW_BYTES_RESET,
             MTC_BW_BURST_RESET);
  bench.run(5 * 1024);
  bench.enable(true, true);
  bench.run_until([&] { return !starts.empty(); }, 20000, "the first demotion frame read");
  bench.apb_write(MTC_BW_BURST, cut);
  uint64_t cut_cycle = bench.cycle;
  const uint64_t hold = bench.args.num("hold", 12000);
  bench.run(hold);
  unsigned started = unsigned(starts.size());
  auto counters = bench.read_counters();
  std::string text;
  for (uint64_t cycle : starts) text += " " + std::to_string(int64_t(cycle) - int64_t(cut_cycle));
  tb_note("bw_cut_under_jobs: BW_BURST cut from %u to %u at the first frame read, demotion frame reads at cycles "
          "from the cut:%s; DEMOTION %u INCOMPRESSIBLE %u JOB_TIMEOUT %u",
          MTC_BW_BURST_RESET, cut, text.c_str(), counters[MTC_CNT_DEMOTION], counters[MTC_CNT_INCOMPRESSIBLE],
          counters[MTC_CNT_JOB_TIMEOUT]);
  TB_CHECK(started <= MTC_BW_BURST_RESET / kAdmitBytes, "%u demotions started with a bucket of %u and BW_BURST %u "
           "for %llu cycles after the cut",
           started, MTC_BW_BURST_RESET, cut, (unsigned long long)hold);
  TB_CHECK(counters[MTC_CNT_DEMOTION] + counters[MTC_CNT_INCOMPRESSIBLE] == started,
           "%u demotions started but DEMOTION %u INCOMPRESSIBLE %u", started, counters[MTC_CNT_DEMOTION],
           counters[MTC_CNT_INCOMPRESSIBLE]);
  TB_CHECK(counters[MTC_CNT_JOB_TIMEOUT] == 0, "JOB_TIMEOUT %u", counters[MTC_CNT_JOB_TIMEOUT]);

  // Back to the reset depth, demotions resume
  bench.apb_write(MTC_BW_BURST, MTC_BW_BURST_RESET);
  bench.run_until([&] { return starts.size() > started; }, 20000, "a demotion after BW_BURST was restored");
  quiesce(bench);
  bench.on_cycle = nullptr;
  expect_log_codes(bench, "bw_cut_under_jobs", {});
  for (uint64_t page = 0; page < 24; page++) bench.host.push(line_read(uint8_t(page), page, 0, 64));
  bench.drain();
  print_stats(bench, "bw_cut_under_jobs");
  bench.audit();
}

// Sweep locks that fail because a demand request got there first, background jobs withdrawn by their
// watchdog, the sweep switched off in the middle of jobs, and every demotion outcome. After each, a bucket of
// exactly one admission must still admit a job.
TOP_TEST(reservation_return) {
  Layout& l = bench.model.layout;
  l.page_count = 512;
  l.frame_count = 160;
  bench.clear_table();
  auto contents = far_contents(96);
  std::vector<uint64_t> near_pages, far_pages;
  for (unsigned i = 0; i < 24; i++) {
    std::shared_ptr<PageBytes> content;
    if (i % 6 == 0)
      content = std::make_shared<PageBytes>();  // all zero
    else if (i % 6 == 1)
      content = random_page(bench.rng);  // incompressible
    else
      content = contents[i];
    bench.preload_near(i, content);
    near_pages.push_back(i);
  }
  for (unsigned i = 0; i < 72; i++) {
    auto loaded = bench.preload_far(100 + i, contents[24 + i], i % 3 == 2);
    mark_referenced(bench, loaded.page);
    far_pages.push_back(loaded.page);
  }
  bench.far.config.latency_min = bench.far.config.latency_max = 60;
  bench.start();
  BackgroundWatch watch;
  watch.attach(bench);
  expect_admission(bench, watch, "reset");

  // Demand reads of the referenced FAR pages while the sweep promotes them
  set_policy(bench, 0, 0, 100, 0x100000, 0x100000);
  bench.enable(true, true);
  for (unsigned i = 0; i < 36; i++) {
    bench.run(bench.rng.range(0, 300));
    uint64_t page = far_pages[bench.rng.below(36)];
    bench.host.push(line_read(uint8_t(i % 16), page, bench.rng.below(64), 1));
  }
  bench.drain();
  expect_log_codes(bench, "reservation_return", {});
  expect_admission(bench, watch, "sweep locks racing demand reads");

  // Background promotions whose watchdog fires while they wait for the decoder
  set_policy(bench, 0, 0, 136, 0x100000, 0x100000);
  bench.apb_write(MTC_JOB_TIMEOUT, 160);
  bench.enable(true, true);
  bench.run(12000);
  quiesce(bench);
  bench.apb_write(MTC_JOB_TIMEOUT, MTC_JOB_TIMEOUT_RESET);
  unsigned timed_out = 0;
  expect_log_codes(bench, "reservation_return", {MTC_ERR_JOB_TIMEOUT, MTC_ERR_RETIRED}, &timed_out);
  tb_note("reservation_return: %u timeouts and retired frames logged with JOB_TIMEOUT 160", timed_out);
  expect_admission(bench, watch, "background jobs ended by their watchdog");

  // The sweep switched off and on at random points of its jobs
  for (unsigned i = 0; i < 12; i++) {
    set_policy(bench, i % 2 ? uint32_t(l.frame_count + 1) : 0, 0, 100, 0x100000, 0x100000);
    bench.enable(true, true);
    bench.run(bench.rng.range(20, 900));
    bench.enable(true, false);
    bench.run(bench.rng.range(0, 40));
  }
  expect_admission(bench, watch, "the sweep switched off in the middle of jobs");

  // Demotions of zero, incompressible and compressible pages, some hit by host writes
  set_policy(bench, uint32_t(l.frame_count + 1), uint32_t(l.frame_count + 1), 0, 0x100000, 0x100000);
  bench.enable(true, true);
  for (unsigned i = 0; i < 40; i++) {
    bench.run(bench.rng.range(50, 400));
    bench.host.push(line_write(bench.rng, uint8_t(i % 16), near_pages[bench.rng.below(24)], bench.rng.below(64), 1));
  }
  bench.drain();
  bench.run(6000);
  quiesce(bench);
  auto counters = bench.read_counters();
  tb_note("reservation_return: PROMOTION %u PREEMPT %u DEMOTION %u ZERO_PAGE %u INCOMPRESSIBLE %u ABORT %u "
          "JOB_TIMEOUT %u",
          counters[MTC_CNT_PROMOTION], counters[MTC_CNT_PREEMPT], counters[MTC_CNT_DEMOTION],
          counters[MTC_CNT_ZERO_PAGE], counters[MTC_CNT_INCOMPRESSIBLE], counters[MTC_CNT_ABORT],
          counters[MTC_CNT_JOB_TIMEOUT]);
  expect_log_codes(bench, "reservation_return", {});
  expect_admission(bench, watch, "demotions with every outcome");
  TB_CHECK(counters[MTC_CNT_ZERO_PAGE] > 0 && counters[MTC_CNT_INCOMPRESSIBLE] > 0 && counters[MTC_CNT_DEMOTION] > 0,
           "not every demotion outcome was reached");
  bench.on_cycle = nullptr;
  expect_log_codes(bench, "reservation_return", {});
  print_stats(bench, "reservation_return");
  bench.audit();
}

// Demand reads issued at stepped delays after a background stream starts, so they preempt
// background promotions before and after the decoder has taken them; then the cap must still admit a job
TOP_TEST(preempt_withdraw) {
  Layout& l = bench.model.layout;
  const unsigned demands = unsigned(bench.args.num("demands", 24));
  l.page_count = 512;
  l.frame_count = 192;
  bench.clear_table();
  preload_near_range(bench, 0, 8);
  auto contents = far_contents(64 + demands);
  std::set<uint64_t> background_sectors;
  for (unsigned i = 0; i < 64; i++) {
    auto loaded = bench.preload_far(100 + i, contents[i], i % 3 == 2);
    mark_referenced(bench, loaded.page);
    background_sectors.insert(loaded.sector);
  }
  std::vector<uint64_t> demand_pages;
  for (unsigned i = 0; i < demands; i++) {
    bench.preload_far(300 + i, contents[64 + i]);
    demand_pages.push_back(300 + i);
  }
  bench.near.config.latency_min = 20;
  bench.near.config.latency_max = 40;
  bench.far.config.latency_min = bench.far.config.latency_max = 60;
  bench.start();
  bench.host.config.valid_percent = 100;
  bench.host.config.rready_percent = 100;

  BackgroundWatch watch;
  uint64_t stream_started = 0;
  unsigned streams = 0;
  watch.on_far_read = [&](uint64_t addr) {
    if (addr % kSectorBytes == 0 && background_sectors.count(addr / kSectorBytes)) {
      stream_started = bench.cycle;
      streams++;
    }
  };
  watch.attach(bench);
  set_policy(bench, 0, 0, 100, 0x100000, 0x100000);
  bench.enable(true, true);

  std::vector<uint64_t> latencies;
  for (unsigned i = 0; i < demands; i++) {
    unsigned before = streams;
    uint64_t waited = bench.cycle;
    while (streams == before && bench.cycle - waited < 30000) bench.run(1);
    if (streams == before) {
      tb_note("preempt_withdraw: no background stream left to meet after %u demand reads", i);
      break;
    }
    uint64_t delay = (i * 37) % 420;
    bench.run(delay);
    auto read = i % 2 ? line_read(uint8_t(16 + i % 16), demand_pages[i], 63, 1)
                      : line_read(uint8_t(16 + i % 16), demand_pages[i], 0, 64);
    bench.host.push(read);
    bench.run_until([&] { return read->done; }, 40000, "the demand read");
    latencies.push_back(read->done_cycle - read->accept_cycle);
    TB_CHECK(read->poisoned_beats() == 0, "demand read of page %#llx poisoned", (unsigned long long)demand_pages[i]);
    TB_CHECK(latencies.back() <= kStreamBound, "demand read of page %#llx, issued %llu cycles after a background "
             "stream started, took %llu cycles from AR",
             (unsigned long long)demand_pages[i], (unsigned long long)(bench.cycle - stream_started),
             (unsigned long long)latencies.back());
  }
  bench.drain();
  quiesce(bench);
  auto counters = bench.read_counters();
  std::string text;
  for (uint64_t latency : latencies) text += " " + std::to_string(latency);
  tb_note("preempt_withdraw: demand reads AR to last beat:%s", text.c_str());
  tb_note("preempt_withdraw: %u background streams started, PROMOTION %u PREEMPT %u JOB_TIMEOUT %u", streams,
          counters[MTC_CNT_PROMOTION], counters[MTC_CNT_PREEMPT], counters[MTC_CNT_JOB_TIMEOUT]);
  TB_CHECK(counters[MTC_CNT_PREEMPT] > 0, "no background promotion was preempted, so the case was not reached");
  TB_CHECK(counters[MTC_CNT_JOB_TIMEOUT] == 0, "JOB_TIMEOUT %u", counters[MTC_CNT_JOB_TIMEOUT]);
  expect_log_codes(bench, "preempt_withdraw", {});
  expect_admission(bench, watch, "preempted background promotions");
  bench.on_cycle = nullptr;
  expect_log_codes(bench, "preempt_withdraw", {});
  print_stats(bench, "preempt_withdraw");
  bench.audit();
}

// With one admission per refill, the sweep waits unlocked at its next page until the refill. A demand read
// of that page lands shortly before the refill, so the sweep's lock meets a locked or changed page. The sweep
// must give its reservation back and go on to the next page.
TOP_TEST(sweep_lock_meets_demand) {
  Layout& l = bench.model.layout;
  l.page_count = 256;
  l.frame_count = 128;
  bench.clear_table();
  preload_near_range(bench, 0, 8);
  const unsigned far_count = 48;
  auto contents = far_contents(far_count);
  std::map<uint64_t, uint64_t> page_of_sector;
  for (unsigned i = 0; i < far_count; i++) {
    auto loaded = bench.preload_far(100 + i, contents[i]);
    mark_referenced(bench, loaded.page);
    page_of_sector[loaded.sector] = loaded.page;
  }
  bench.far.config.latency_min = bench.far.config.latency_max = 60;
  bench.start();
  bench.host.config.valid_percent = 100;
  bench.host.config.rready_percent = 100;

  // Background streams by page, from the far AR at their first sector
  std::vector<std::pair<uint64_t, uint64_t>> streams;  // cycle, page
  BackgroundWatch watch;
  watch.on_far_read = [&](uint64_t addr) {
    auto found = page_of_sector.find(addr / kSectorBytes);
    if (addr % kSectorBytes == 0 && found != page_of_sector.end()) streams.emplace_back(bench.cycle, found->second);
  };
  watch.attach(bench);
  set_policy(bench, 0, 0, 100, kAdmitBytes, kAdmitBytes);
  bench.enable(true, true);
  auto next_stream = [&](const char* what) {
    size_t before = streams.size();
    bench.run_until([&] { return streams.size() > before; }, 12000, what);
    return streams.back();
  };
  next_stream("the first background stream");
  auto second = next_stream("the second background stream");
  uint64_t phase = second.first % 1024;

  static const unsigned leads[] = {8, 24, 48, 96, 160, 240, 400, 700};
  unsigned met = 0, trials = 0;
  std::map<uint64_t, uint64_t> read_cycle;
  for (unsigned lead : leads) {
    uint64_t candidate = streams.back().second + 1;
    if (candidate >= 100 + far_count - 2) break;
    uint64_t refill = bench.cycle - bench.cycle % 1024 + phase;
    while (refill < bench.cycle + lead + 2) refill += 1024;
    bench.run(refill - lead - bench.cycle);
    auto read = line_read(uint8_t(trials), candidate, 63, 1);
    bench.host.push(read);
    auto seen = next_stream("a background stream after the demand read");
    bench.run_until([&] { return read->done; }, 20000, "the demand read");
    TB_CHECK(read->poisoned_beats() == 0, "demand read of page %#llx poisoned", (unsigned long long)candidate);
    read_cycle[candidate] = read->done_cycle;
    if (seen.second != candidate) met++;
    tb_note("sweep_lock_meets_demand: read of page %#llx %u cycles before the refill, next background stream page "
            "%#llx at %lld cycles from the refill",
            (unsigned long long)candidate, lead, (unsigned long long)seen.second,
            (long long)(int64_t(seen.first) - int64_t(refill)));
    trials++;
  }
  next_stream("background streams after the trials");
  bench.drain();
  quiesce(bench);
  auto counters = bench.read_counters();
  tb_note("sweep_lock_meets_demand: %u trials, %u in which the demand read took the page from the sweep, %zu "
          "background streams; PROMOTION %u PREEMPT %u",
          trials, met, streams.size(), counters[MTC_CNT_PROMOTION], counters[MTC_CNT_PREEMPT]);
  TB_CHECK(met > 0, "the demand read never took the sweep's page, so the case was not reached");
  for (auto& [cycle, page] : streams) {
    auto found = read_cycle.find(page);
    TB_CHECK(found == read_cycle.end() || cycle < found->second, "the sweep streamed page %#llx %llu cycles after a "
             "demand read had brought it near",
             (unsigned long long)page, (unsigned long long)(found == read_cycle.end() ? 0 : cycle - found->second));
  }
  expect_log_codes(bench, "sweep_lock_meets_demand", {});
  bench.on_cycle = nullptr;
  print_stats(bench, "sweep_lock_meets_demand");
  bench.audit();
}
