#include <algorithm>
#include <set>

#include "Vmtc_top.h"
#include "mtc_regs.h"
#include "races.h"

namespace {

constexpr unsigned kSourceMigrate = 3;
constexpr unsigned kBackgroundBit = 4;
constexpr unsigned kCacheSets = 1024;
constexpr uint32_t kAdmitBytes = 7680;
constexpr uint64_t kStreamBound = 1200;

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

// R4-4: reads, writes, fills and evictions of one cache set in consecutive cycles, then the flags in the table
TOP_TEST(flags_same_set) {
  Layout& l = bench.model.layout;
  l.page_count = 8 * kCacheSets;
  bench.clear_table();
  preload_near_range(bench, 0, 2);

  // Eight pages in each of two neighbouring sets, twice the ways of a set
  struct Tracked {
    uint64_t page;
    bool near, incompressible, referenced;
    bool written = false, accessed = false;
  };
  std::vector<Tracked> pages;
  for (uint64_t set : {3, 4})
    for (uint64_t k = 0; k < 8; k++) {
      Tracked tracked{set + kCacheSets * k, k != 7, bench.rng.chance(50), bench.rng.chance(50)};
      if (tracked.near) {
        bench.preload_near(tracked.page, random_page(bench.rng));
        EntryFields fields = unpack_fields(bench.read_raw_entry(tracked.page));
        fields.incompressible = tracked.incompressible;
        fields.referenced = tracked.referenced;
        bench.write_entry(tracked.page, fields);
      } else {
        bench.preload_zero(tracked.page);
        tracked.incompressible = tracked.referenced = false;
      }
      pages.push_back(tracked);
    }
  bench.near.config.latency_min = 2;
  bench.near.config.latency_max = 14;
  bench.near.config.ready_percent = 100;
  bench.start();
  bench.host.config.valid_percent = 100;
  bench.host.config.rready_percent = 100;
  bench.host.config.bready_percent = 100;

  auto check_table = [&](const char* when) {
    uint32_t status = bench.command(MTC_OP_FLUSH);
    TB_CHECK(!(status & MTC_CMD_STATUS_ERROR), "FLUSH ended with an error (CMD_STATUS %#x)", status);
    unsigned set_bits = 0;
    for (auto& tracked : pages) {
      SecdedResult decoded = secded_decode(bench.read_raw_entry(tracked.page));
      TB_CHECK(decoded.kind == SecdedResult::kClean, "%s: page %#llx entry has syndrome %#x", when,
               (unsigned long long)tracked.page, decoded.syndrome);
      EntryFields f = unpack_fields(decoded.corrected);
      bool near = tracked.near || tracked.written;
      TB_CHECK(f.state == (near ? kNear : kZero), "%s: page %#llx is %s", when, (unsigned long long)tracked.page,
               state_name(f.state));
      bool incompressible = tracked.incompressible && !tracked.written;
      TB_CHECK(f.incompressible == incompressible, "%s: page %#llx has incompressible %d, expected %d (initially %d, "
               "%s)",
               when, (unsigned long long)tracked.page, f.incompressible, incompressible, tracked.incompressible,
               tracked.written ? "written" : "never written");
      if (near) {
        bool referenced = tracked.referenced || tracked.accessed;
        TB_CHECK(f.referenced == referenced, "%s: page %#llx has referenced %d, expected %d (initially %d, %s)", when,
                 (unsigned long long)tracked.page, f.referenced, referenced, tracked.referenced,
                 tracked.accessed ? "accessed" : "never accessed");
      }
      set_bits += f.incompressible + f.referenced;
    }
    tb_note("flags_same_set: %s: flags of %zu pages match, %u bits set", when, pages.size(), set_bits);
  };

  // Bursts of single-line requests accepted back to back, so lookups of one set follow each other cycle by cycle
  const unsigned rounds = unsigned(bench.args.num("rounds", 24));
  unsigned reads = 0, writes = 0;
  for (unsigned round = 0; round < rounds; round++) {
    std::vector<std::pair<size_t, HostTxnPtr>> batch;
    unsigned count = bench.rng.range(4, 24);
    for (unsigned i = 0; i < count; i++) {
      size_t pick = bench.rng.below(unsigned(pages.size()));
      auto& tracked = pages[pick];
      bool write = bench.rng.chance(25) || (round == rounds - 1 && i < 2);
      uint8_t id = uint8_t(bench.rng.below(32));
      unsigned line = bench.rng.below(64);
      auto txn = write ? line_write(bench.rng, id, tracked.page, line, 1) : line_read(id, tracked.page, line, 1);
      batch.emplace_back(pick, txn);
      bench.host.push(txn);
      write ? writes++ : reads++;
    }
    bench.drain();
    for (auto& [pick, txn] : batch) {
      TB_CHECK(txn->write ? txn->bresp == kOkay : txn->poisoned_beats() == 0, "request to page %#llx failed",
               (unsigned long long)pages[pick].page);
      pages[pick].accessed = true;
      if (txn->write) pages[pick].written = true;
    }
    if (round % 8 == 7) check_table(("round " + std::to_string(round + 1)).c_str());
  }
  tb_note("flags_same_set: %u reads and %u writes of 16 pages in sets 3 and 4", reads, writes);

  // QUARANTINE of NEAR pages while other pages of the same set are read, then RELEASE
  std::vector<size_t> targets;
  for (size_t i = 0; i < 8 && targets.size() < 2; i++)
    if (pages[i].near || pages[i].written) targets.push_back(i);
  TB_CHECK(targets.size() == 2, "fewer than two NEAR pages in set 3");
  uint32_t frames[2];
  for (unsigned i = 0; i < 2; i++) frames[i] = unpack_fields(bench.read_raw_entry(pages[targets[i]].page)).frame;
  uint32_t free_before = bench.apb_read(MTC_FREE_FRAMES);
  for (size_t i = 2; i < 8; i++) {
    bench.host.push(line_read(uint8_t(i), pages[i].page, 5, 1));
    pages[i].accessed = true;
  }
  for (unsigned i = 0; i < 2; i++) {
    uint64_t page = pages[targets[i]].page;
    bench.model.page(page).may_error = true;
    bench.model.page(page).quarantine_on_error = false;
    bench.apb_write(MTC_CMD_PAGE, uint32_t(page));
    bench.apb_write(MTC_CMD, MTC_OP_QUARANTINE);
    bench.host.push(line_read(uint8_t(40 + i), pages[(i + 3) % 8].page, 9, 1));
    bench.run_until([&] { return !(bench.apb_read(MTC_CMD_STATUS) & MTC_CMD_STATUS_BUSY); }, 20000,
                    "QUARANTINE to finish");
    bench.model.page(page).quarantined_since = bench.cycle;
  }
  bench.drain();
  uint32_t status = bench.command(MTC_OP_FLUSH);
  TB_CHECK(!(status & MTC_CMD_STATUS_ERROR), "FLUSH ended with an error (CMD_STATUS %#x)", status);
  for (unsigned i = 0; i < 2; i++) {
    uint64_t page = pages[targets[i]].page;
    EntryFields f = unpack_fields(bench.read_raw_entry(page));
    TB_CHECK(f.state == kQuarantined && f.incompressible && f.frame == frames[i], "quarantined NEAR page %#llx reads "
             "%s with incompressible %d and frame %u, expected its frame %u to stay valid",
             (unsigned long long)page, state_name(f.state), f.incompressible, f.frame, frames[i]);
  }
  for (unsigned i = 0; i < 2; i++) {
    uint64_t page = pages[targets[i]].page;
    status = bench.command(MTC_OP_RELEASE, page);
    TB_CHECK(!(status & MTC_CMD_STATUS_ERROR), "RELEASE of page %#llx ended with CMD_STATUS %#x",
             (unsigned long long)page, status);
    bench.model.release(page, bench.cycle);
    pages[targets[i]] = Tracked{page, false, false, false};
  }
  bench.run_until([&] { return bench.apb_read(MTC_FREE_FRAMES) >= free_before + 2; }, 20000,
                  "the two released frames to return");
  bench.run(500);
  uint32_t free_after = bench.apb_read(MTC_FREE_FRAMES);
  TB_CHECK(free_after == free_before + 2, "FREE_FRAMES went from %u to %u after releasing two NEAR pages",
           free_before, free_after);
  check_table("after QUARANTINE and RELEASE");
  expect_log_codes(bench, "flags_same_set", {});
  print_stats(bench, "flags_same_set");
  bench.audit();
}

// R4-1: JOB_TIMEOUT swept across the time a second and third read wait for the decoder, so the watchdog fires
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
  for (MemModel* memory : {&bench.near, &bench.far}) {
    memory->config.latency_min = memory->config.latency_max = 60;
    memory->config.ready_percent = 100;
  }
  bench.start();
  bench.host.config.valid_percent = 100;
  bench.host.config.rready_percent = 100;
  bench.host.config.bready_percent = 100;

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

// R4-5 and R4-7: demand reads issued at stepped delays after a background stream starts, so they preempt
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

// R4-7: sweep locks that fail because a demand request got there first, background jobs withdrawn by their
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

// R4-8: BW_BURST cut below one admission while two admitted demotions hold their reservations. No further job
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

// R4-6: with one admission per refill, the sweep waits unlocked at its next page until the refill. A demand read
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

// R4-3 and R4-2: one demand read at a time whose watchdog fires while its far beats are still on their way, so
// before its decode starts, or with +far_latency=60 in the middle of its decode. The read must end, and the frame
// the job took must come back, because every write to it answers.
TOP_TEST(timeout_before_decode) {
  Layout& l = bench.model.layout;
  l.page_count = 256;
  l.frame_count = 32;
  bench.clear_table();
  preload_near_range(bench, 0, 4);
  auto contents = far_contents(4);
  for (unsigned i = 0; i < 4; i++) bench.preload_far(64 + i, contents[i]);
  const unsigned far_latency = unsigned(bench.args.num("far_latency", 800));
  const uint32_t timeout = uint32_t(bench.args.num("timeout", 300));
  bench.far.config.latency_min = bench.far.config.latency_max = far_latency;
  bench.far.config.ready_percent = 100;
  bench.start();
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

// R4-9: a host write to a FAR page whose promotion times out. The page stays FAR, and the write must end rather
// than replay into a new promotion that times out the same way.
TOP_TEST(timeout_write_far) {
  Layout& l = bench.model.layout;
  l.page_count = 256;
  l.frame_count = 32;
  bench.clear_table();
  preload_near_range(bench, 0, 4);
  auto contents = far_contents(2);
  for (unsigned i = 0; i < 2; i++) bench.preload_far(64 + i, contents[i]);
  const unsigned far_latency = unsigned(bench.args.num("far_latency", 800));
  const uint32_t timeout = uint32_t(bench.args.num("timeout", 300));
  bench.far.config.latency_min = bench.far.config.latency_max = far_latency;
  bench.far.config.ready_percent = 100;
  bench.start();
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
