// Bandwidth cap of background jobs against a bucket model
#include <algorithm>
#include <climits>

#include "Vmtc_top.h"
#include "mtc_regs.h"
#include "races.h"

namespace {

constexpr uint64_t kWindow = 1024;
constexpr int64_t kAdmitBytes = 7680;
constexpr int64_t kFrameBytes = 4096;
constexpr unsigned kBackgroundJobs = 3;

// A background burst, taken in the cycle its VALID is first asserted
struct CapBurst {
  uint64_t cycle;
  bool far, write;
  unsigned slot;
  int64_t bytes;
  bool frame_read() const { return !far && !write; }
};

struct CapMonitor {
  std::vector<CapBurst> bursts;
  bool pending[4] = {};

  void channel(Bench& bench, unsigned index, bool valid, bool ready, uint8_t id, unsigned len, bool far, bool write) {
    bool first = valid && !pending[index];
    pending[index] = valid && !ready;
    if (!first || !(id & 4)) return;
    if (!far && (id >> 6) != 3) return;
    bursts.push_back(CapBurst{bench.cycle, far, write, unsigned(id & 3), int64_t(len + 1) * (far ? 32 : 64)});
  }

  void attach(Bench& bench) {
    bench.on_cycle = [this, &bench] {
      Vmtc_top* t = bench.top;
      channel(bench, 0, t->near_arvalid_o, t->near_arready_i, t->near_arid_o, t->near_arlen_o, false, false);
      channel(bench, 1, t->near_awvalid_o, t->near_awready_i, t->near_awid_o, t->near_awlen_o, false, true);
      channel(bench, 2, t->far_arvalid_o, t->far_arready_i, t->far_arid_o, t->far_arlen_o, true, false);
      channel(bench, 3, t->far_awvalid_o, t->far_awready_i, t->far_awid_o, t->far_awlen_o, true, true);
    };
  }
};

// Writes that the model follows, each in force from the cycle after its APB access
struct CapWrite {
  enum Kind { kBytes, kBurst, kMigrate } kind;
  uint64_t cycle;
  uint32_t value;
};

struct CapWrites {
  std::vector<CapWrite> writes;
  uint32_t bytes = MTC_BW_BYTES_RESET, burst = MTC_BW_BURST_RESET;

  void set(Bench& bench, uint32_t new_bytes, uint32_t new_burst) {
    if (new_bytes != bytes) {
      bench.apb_write(MTC_BW_BYTES, new_bytes);
      writes.push_back(CapWrite{CapWrite::kBytes, bench.cycle, new_bytes});
      bytes = new_bytes;
    }
    if (new_burst != burst) {
      bench.apb_write(MTC_BW_BURST, new_burst);
      writes.push_back(CapWrite{CapWrite::kBurst, bench.cycle, new_burst});
      burst = new_burst;
    }
  }

  void migrate(Bench& bench, bool on) {
    bench.enable(true, on);
    writes.push_back(CapWrite{CapWrite::kMigrate, bench.cycle, on});
  }

  uint64_t last_before(uint64_t cycle) const {
    uint64_t last = 0;
    for (auto& write : writes)
      if (write.kind != CapWrite::kMigrate && write.cycle <= cycle) last = write.cycle;
    return last;
  }
};

// One background job, rebuilt from the bursts of its job slot. A demotion reads its 4,096-byte frame and then
// writes its stream, a background promotion reads its stream and then writes the frame.
struct CapJob {
  unsigned slot;
  bool demotion;
  uint64_t first = 0, last = 0;
  int64_t total = 0;
  std::vector<size_t> bursts;

  // The reservation that the job still holds after the bursts it issued before cycle
  int64_t held_before(const std::vector<CapBurst>& all, uint64_t cycle) const {
    int64_t issued = 0;
    for (size_t index : bursts)
      if (all[index].cycle < cycle) issued += all[index].bytes;
    return (demotion ? kAdmitBytes : total) - issued;
  }
};

std::vector<CapJob> split_jobs(const std::vector<CapBurst>& bursts) {
  std::vector<CapJob> jobs;
  int open[4] = {-1, -1, -1, -1};
  for (size_t i = 0; i < bursts.size(); i++) {
    const CapBurst& burst = bursts[i];
    int current = open[burst.slot];
    bool starts = current < 0;
    if (!starts) {
      CapJob& job = jobs[size_t(current)];
      const CapBurst& head = bursts[job.bursts.front()];
      bool wrote = false;
      int64_t frame_read = 0;
      for (size_t index : job.bursts) {
        wrote |= bursts[index].write;
        if (bursts[index].frame_read()) frame_read += bursts[index].bytes;
      }
      if (!burst.write)
        starts = wrote || burst.frame_read() != head.frame_read() || (burst.frame_read() && frame_read >= kFrameBytes);
    }
    if (starts) {
      open[burst.slot] = int(jobs.size());
      CapJob job;
      job.slot = burst.slot;
      job.demotion = burst.frame_read();
      job.first = burst.cycle;
      jobs.push_back(job);
    }
    CapJob& job = jobs[size_t(open[burst.slot])];
    job.bursts.push_back(i);
    job.last = burst.cycle;
    job.total += burst.bytes;
  }
  return jobs;
}

struct CapResult {
  unsigned overdrawn = 0;
  uint64_t overdrawn_cycle = 0;
  int64_t overdrawn_by = 0;
  int64_t least_left = INT64_MAX;
  uint64_t least_left_cycle = 0;
  unsigned not_admissible = 0;
  uint64_t not_admissible_cycle = 0;
  unsigned cuts = 0, cuts_exact = 0, cuts_bounded = 0;
  int64_t widest_floor_gap = 0;
};

// Refills land in cycles reset + 1,024 k and use the BW_BYTES in force then. A BW_BURST write cuts the level to
// the new depth, but not below what started jobs still hold. Which jobs hold a reservation at a cut is only
// partly visible at the ports, so we take the largest floor they could hold and keep the smallest one beside it
// to tell how often the choice mattered.
class BucketModel {
 public:
  BucketModel(const std::vector<CapBurst>& bursts_in, const std::vector<CapJob>& jobs_in, const CapWrites& writes_in,
              uint64_t reset_cycle_in, uint64_t job_bound_in)
      : bursts(bursts_in), jobs(jobs_in), writes(writes_in), reset_cycle(reset_cycle_in), job_bound(job_bound_in) {}

  const std::vector<CapBurst>& bursts;
  const std::vector<CapJob>& jobs;
  const CapWrites& writes;
  uint64_t reset_cycle, job_bound;

  // Filled by run()
  std::vector<int64_t> level_before;             // upper level before the charges of each burst's cycle
  std::map<uint64_t, int64_t> refill_gain;        // upper level gained at each refill
  std::vector<std::pair<uint64_t, int64_t>> free_trace;  // bytes free for a new job, from each cycle on
  CapResult result;

  void run(uint64_t stop);
  int64_t best_free(uint64_t from, uint64_t to) const;

 private:
  int64_t held_by_started(uint64_t cycle) const;
  void cut(uint64_t cycle, int64_t depth, bool migrate_on);
  int64_t high = 0, low = 0;
};

// Bytes that started jobs certainly hold: jobs with a burst before cycle and one at or after it
int64_t BucketModel::held_by_started(uint64_t cycle) const {
  int64_t held = 0;
  for (auto& job : jobs)
    if (job.first < cycle && cycle <= job.last) held += job.held_before(bursts, cycle);
  return held;
}

int64_t BucketModel::best_free(uint64_t from, uint64_t to) const {
  int64_t best = INT64_MIN;
  auto at = std::upper_bound(free_trace.begin(), free_trace.end(), std::make_pair(from, INT64_MAX));
  if (at != free_trace.begin()) best = std::prev(at)->second;
  for (; at != free_trace.end() && at->first <= to; ++at) best = std::max(best, at->second);
  return best;
}

void BucketModel::cut(uint64_t cycle, int64_t depth, bool migrate_on) {
  result.cuts++;
  int64_t certain = 0;
  unsigned started = 0;
  std::vector<int64_t> maybe;
  for (auto& job : jobs) {
    if (job.first < cycle && cycle <= job.last) {
      certain += job.held_before(bursts, cycle);
      started++;
    } else if (job.last < cycle && cycle < job.first + job_bound) {
      // Its bursts are done but it may not have ended, so a demotion may still hold what it left unused
      maybe.push_back(job.demotion ? kAdmitBytes - job.total : 0);
    } else if (cycle <= job.first && job.last < cycle + 3 * job_bound && migrate_on) {
      // Admitted before the cut only if the bucket had room for it since its watchdogs could have started
      uint64_t from = job.last > 3 * job_bound ? job.last - 3 * job_bound : 0;
      if (best_free(from, cycle - 1) >= kAdmitBytes) maybe.push_back(kAdmitBytes);
    }
  }
  std::sort(maybe.rbegin(), maybe.rend());
  int64_t most = certain;
  for (size_t i = 0; i < maybe.size() && started + i < kBackgroundJobs; i++) most += maybe[i];

  int64_t cut_high = std::max(std::min(high, depth), std::min(most, high));
  int64_t cut_low = std::max(std::min(low, depth), std::min(certain, low));
  if (std::min(high, depth) >= std::min(most, high)) result.cuts_exact++;
  else result.cuts_bounded++;
  result.widest_floor_gap = std::max(result.widest_floor_gap, cut_high - cut_low);
  high = cut_high;
  low = cut_low;
}

void BucketModel::run(uint64_t stop) {
  int64_t bytes = MTC_BW_BYTES_RESET, depth = MTC_BW_BURST_RESET;
  bool migrate_on = false;
  size_t next_write = 0, next_burst = 0;
  uint64_t next_refill = reset_cycle + kWindow;
  level_before.assign(bursts.size(), 0);

  auto note_free = [&](uint64_t cycle) {
    int64_t free = migrate_on ? high - held_by_started(cycle) : INT64_MIN;
    if (free_trace.empty() || free_trace.back().second != free) free_trace.emplace_back(cycle, free);
  };

  for (;;) {
    uint64_t cycle = next_refill;
    if (next_write < writes.writes.size()) cycle = std::min(cycle, writes.writes[next_write].cycle);
    if (next_burst < bursts.size()) cycle = std::min(cycle, bursts[next_burst].cycle);
    if (cycle >= stop) break;

    // Register writes of this cycle
    for (; next_write < writes.writes.size() && writes.writes[next_write].cycle == cycle; next_write++) {
      const CapWrite& write = writes.writes[next_write];
      if (write.kind == CapWrite::kBytes) bytes = write.value;
      if (write.kind == CapWrite::kMigrate) migrate_on = write.value;
      if (write.kind == CapWrite::kBurst) {
        depth = write.value;
        cut(cycle, depth, migrate_on);
      }
    }

    // Refill, which never lowers a level left above the depth by a cut
    if (cycle == next_refill) {
      int64_t before = high;
      high = std::max(high, std::min(high + bytes, depth));
      low = std::max(low, std::min(low + bytes, depth));
      refill_gain[cycle] = high - before;
      next_refill += kWindow;
    }
    note_free(cycle);

    // Charges of this cycle
    for (; next_burst < bursts.size() && bursts[next_burst].cycle == cycle; next_burst++) {
      const CapBurst& burst = bursts[next_burst];
      level_before[next_burst] = high;
      if (high < burst.bytes) {
        if (!result.overdrawn) result.overdrawn_cycle = cycle;
        result.overdrawn++;
        result.overdrawn_by = std::max(result.overdrawn_by, burst.bytes - high);
      }
      high -= burst.bytes;
      low -= burst.bytes;
      if (high < result.least_left) {
        result.least_left = high;
        result.least_left_cycle = cycle;
      }
    }
    note_free(cycle + 1);
  }
}

// 36 NEAR pages to demote and 36 referenced FAR pages to promote, then the
// start of the block. Returns the cycle the reset was released in.
uint64_t start_cap_pages(Bench& bench) {
  Layout& l = bench.model.layout;
  l.page_count = 512;
  l.frame_count = 96;
  bench.clear_table();
  auto contents = far_contents(72);
  for (unsigned i = 0; i < 36; i++) bench.preload_near(i, contents[i]);
  for (unsigned i = 0; i < 36; i++) {
    bench.preload_far(100 + i, contents[36 + i], i % 3 == 2);
    mark_referenced(bench, 100 + i);
  }
  bench.start();
  return bench.cycle - bench.out_of_reset;
}

}  // namespace

// BW_BYTES and BW_BURST rewritten while demotions and background promotions run
TOP_TEST(bw_cap_change) {
  Layout& l = bench.model.layout;
  const uint64_t reset_cycle = start_cap_pages(bench);
  const uint64_t job_bound = MTC_JOB_TIMEOUT_RESET;
  CapWrites cap;
  CapMonitor ports;
  ports.attach(bench);

  // The bucket fills to BW_BURST while the sweep is off
  set_policy(bench, uint32_t(l.frame_count + 1), 0, 0, MTC_BW_BYTES_RESET, MTC_BW_BURST_RESET);
  bench.run(5 * kWindow);

  // BW_BURST lowered over a full bucket with no job open, so the cut is exact
  cap.set(bench, 4096, 8192);
  cap.migrate(bench, true);
  bench.run(12 * kWindow);

  // One admission per refill. The level never passes 7,680, so every job starts on exactly that.
  cap.set(bench, uint32_t(kAdmitBytes), uint32_t(kAdmitBytes));
  uint64_t exact_from = bench.cycle + job_bound;
  bench.run(32 * kWindow);
  uint64_t exact_to = bench.cycle;
  cap.set(bench, 8192, 8192);
  bench.run(6 * kWindow);

  // Random rewrites under traffic, and some cuts after the jobs have drained
  static const uint32_t rates[] = {0, 1024, 4096, 8192, 16384};
  static const uint32_t depths[] = {4096, 8192, 12288, 16384, 24576};
  unsigned rewrites = unsigned(bench.args.num("rewrites", 12));
  for (unsigned i = 0; i < rewrites; i++) {
    if (bench.rng.chance(25)) {
      cap.migrate(bench, false);
      bench.run(job_bound + 2000);
      cap.set(bench, cap.bytes, depths[bench.rng.below(3)]);
      bench.run(bench.rng.range(0, 2000));
      cap.migrate(bench, true);
    } else {
      unsigned pick = bench.rng.below(3);
      uint32_t bytes = pick != 1 ? rates[bench.rng.below(5)] : cap.bytes;
      uint32_t burst = pick != 0 ? depths[bench.rng.below(5)] : cap.burst;
      cap.set(bench, bytes, burst);
    }
    bench.run(bench.rng.range(300, 4000));
  }
  cap.set(bench, 4096, 12288);
  bench.run(12 * kWindow);
  uint64_t stop = bench.cycle;
  quiesce(bench);

  std::vector<CapBurst> background;
  for (auto& burst : ports.bursts)
    if (burst.cycle < stop) background.push_back(burst);
  std::vector<CapJob> jobs = split_jobs(background);
  BucketModel model(background, jobs, cap, reset_cycle, job_bound);
  model.run(stop);
  CapResult& result = model.result;

  // Every job needs a cycle with 7,680 bytes free since its watchdog could have started
  int64_t exact_margin = INT64_MAX;
  unsigned exact_jobs = 0;
  for (auto& job : jobs) {
    uint64_t from = job.last > 3 * job_bound ? job.last - 3 * job_bound : 0;
    int64_t best = model.best_free(from, job.first);
    if (best < kAdmitBytes) {
      if (!result.not_admissible) result.not_admissible_cycle = job.first;
      result.not_admissible++;
      tb_note("bw_cap_change: %s on slot %u from %llu had at most %lld bytes free before it",
              job.demotion ? "demotion" : "promotion", job.slot, (unsigned long long)job.first, (long long)best);
    }
    if (from >= exact_from && job.first < exact_to) {
      exact_jobs++;
      exact_margin = std::min(exact_margin, best - kAdmitBytes);
    }
  }

  // Windows of 1,024 cycles, against the model and in the simple form where no write is near
  uint64_t fullest = 0, fullest_cycle = 0, fullest_allowed = 1;
  unsigned windows = 0, simple_windows = 0;
  size_t end = 0;
  int64_t sum = 0;
  for (size_t first = 0; first < background.size(); first++) {
    uint64_t begin = background[first].cycle;
    while (end < background.size() && background[end].cycle < begin + kWindow) sum += background[end++].bytes;
    if (first > 0 && background[first - 1].cycle == begin) {
      sum -= background[first].bytes;
      continue;
    }
    int64_t allowed = model.level_before[first];
    for (auto it = model.refill_gain.upper_bound(begin); it != model.refill_gain.end() && it->first < begin + kWindow;
         ++it)
      allowed += it->second;
    windows++;
    if (uint64_t(sum) * fullest_allowed > fullest * uint64_t(std::max<int64_t>(allowed, 1))) {
      fullest = uint64_t(sum);
      fullest_cycle = begin;
      fullest_allowed = uint64_t(std::max<int64_t>(allowed, 1));
    }
    // The simple form needs the level within the depth, which a cut above the open reservations can delay
    uint32_t bytes_then = MTC_BW_BYTES_RESET, burst_then = MTC_BW_BURST_RESET;
    for (auto& write : cap.writes) {
      if (write.cycle > begin) break;
      if (write.kind == CapWrite::kBytes) bytes_then = write.value;
      if (write.kind == CapWrite::kBurst) burst_then = write.value;
    }
    uint64_t last_write = cap.last_before(begin + kWindow);
    if (begin + kWindow <= stop && last_write + 4 * job_bound <= begin && model.level_before[first] <= burst_then) {
      simple_windows++;
      uint64_t simple = uint64_t(bytes_then) + burst_then;
      TB_CHECK(uint64_t(sum) <= simple, "%lld background bytes in the 1,024 cycles from %llu, BW_BYTES %u plus "
               "BW_BURST %u allow %llu", (long long)sum, (unsigned long long)begin, bytes_then, burst_then,
               (unsigned long long)simple);
    }
    sum -= background[first].bytes;
  }

  int64_t total = 0;
  unsigned demotions = 0;
  for (auto& burst : background) total += burst.bytes;
  for (auto& job : jobs) demotions += job.demotion;
  auto counters = bench.read_counters();
  std::string trail;
  for (auto& write : cap.writes)
    trail += std::string(" ") + (write.kind == CapWrite::kBytes ? "BW_BYTES" : write.kind == CapWrite::kBurst ?
                                 "BW_BURST" : "MIGRATE") + "=" + std::to_string(write.value) + "@" +
             std::to_string(write.cycle);
  tb_note("bw_cap_change: writes:%s", trail.c_str());
  tb_note("bw_cap_change: %zu background bursts in %zu jobs (%u demotions), %lld bytes over %llu cycles",
          background.size(), jobs.size(), demotions, (long long)total, (unsigned long long)(stop - reset_cycle));
  tb_note("bw_cap_change: bucket overdrawn %u times (first at %llu, by up to %lld bytes), least left after a charge "
          "%lld bytes at %llu, %u jobs with no admissible cycle",
          result.overdrawn, (unsigned long long)result.overdrawn_cycle, (long long)result.overdrawn_by,
          (long long)result.least_left, (unsigned long long)result.least_left_cycle, result.not_admissible);
  tb_note("bw_cap_change: %u BW_BURST writes, %u cut exactly, %u with the floor of open jobs taken at its largest "
          "(largest gap to the smallest floor %lld bytes)",
          result.cuts, result.cuts_exact, result.cuts_bounded, (long long)result.widest_floor_gap);
  tb_note("bw_cap_change: %u jobs admitted while BW_BURST was 7,680, least margin over 7,680 free bytes %lld",
          exact_jobs, exact_jobs ? (long long)exact_margin : 0LL);
  tb_note("bw_cap_change: %u windows against the model, fullest %llu of %llu bytes at %llu, %u windows in the "
          "simple form", windows, (unsigned long long)fullest, (unsigned long long)fullest_allowed,
          (unsigned long long)fullest_cycle, simple_windows);
  tb_note("bw_cap_change: DEMOTION %u PROMOTION %u ZERO_PAGE %u INCOMPRESSIBLE %u JOB_TIMEOUT %u",
          counters[MTC_CNT_DEMOTION], counters[MTC_CNT_PROMOTION], counters[MTC_CNT_ZERO_PAGE],
          counters[MTC_CNT_INCOMPRESSIBLE], counters[MTC_CNT_JOB_TIMEOUT]);

  TB_CHECK(result.overdrawn == 0, "background bursts overdraw the bucket %u times, first at cycle %llu, by up to "
           "%lld bytes", result.overdrawn, (unsigned long long)result.overdrawn_cycle, (long long)result.overdrawn_by);
  TB_CHECK(result.not_admissible == 0, "%u background jobs started without 7,680 free bytes, the first at %llu",
           result.not_admissible, (unsigned long long)result.not_admissible_cycle);
  TB_CHECK(exact_jobs > 0, "no job was admitted while BW_BURST was 7,680");
  TB_CHECK(exact_margin == 0, "with BW_BURST at 7,680 the jobs found at least %lld bytes more than 7,680 free",
           (long long)exact_margin);
  TB_CHECK(simple_windows > 0, "no window was far enough from a register write for the simple form");
  TB_CHECK(total >= 8 * kAdmitBytes, "only %lld background bytes, so the load was not background-heavy",
           (long long)total);
  TB_CHECK(counters[MTC_CNT_JOB_TIMEOUT] == 0, "JOB_TIMEOUT %u", counters[MTC_CNT_JOB_TIMEOUT]);
  auto log = bench.pop_log();
  for (auto& entry : log)
    tb_note("bw_cap_change: log code %u source %u page %#llx", entry.code, entry.source,
            (unsigned long long)entry.page);
  TB_CHECK(log.empty(), "%zu errors logged in a run that injects none", log.size());
  bench.on_cycle = nullptr;
  print_stats(bench, "bw_cap_change");
  bench.audit();
}

namespace {

// Runs on to a point a quarter of the way into a refill window, so that a pair of register writes never straddles
// a refill
void align_to_window(Bench& bench, uint64_t reset_cycle) {
  uint64_t offset = (bench.cycle - reset_cycle) % kWindow;
  bench.run((kWindow + kWindow / 4 - offset) % kWindow);
}

uint64_t refill_after(uint64_t cycle, uint64_t reset_cycle) {
  return reset_cycle + kWindow * ((cycle - reset_cycle) / kWindow + 1);
}

}  // namespace

// The bucket held one byte short of an admission with background work waiting
TOP_TEST(bw_cap_exact) {
  Layout& l = bench.model.layout;
  const uint64_t reset_cycle = start_cap_pages(bench);
  const uint64_t job_bound = MTC_JOB_TIMEOUT_RESET;
  CapWrites cap;
  CapMonitor ports;
  ports.attach(bench);
  set_policy(bench, uint32_t(l.frame_count + 1), 0, 0, MTC_BW_BYTES_RESET, MTC_BW_BURST_RESET);

  // Depth one byte short of an admission
  cap.set(bench, 8192, uint32_t(kAdmitBytes - 1));
  bench.run(3 * kWindow);
  cap.migrate(bench, true);
  bench.run(6 * kWindow);

  // Depth raised to an admission with no refill behind it
  align_to_window(bench, reset_cycle);
  cap.set(bench, 0, uint32_t(kAdmitBytes));
  bench.run(6 * kWindow);

  // Level cut to two bytes short, then one byte per refill. The second refill completes the admission.
  align_to_window(bench, reset_cycle);
  cap.set(bench, 0, uint32_t(kAdmitBytes - 2));
  bench.run(2 * kWindow);
  align_to_window(bench, reset_cycle);
  cap.set(bench, 1, uint32_t(kAdmitBytes));
  uint64_t first_refill = refill_after(bench.cycle, reset_cycle);
  uint64_t open_refill = first_refill + kWindow;
  bench.run(4 * kWindow);

  // Back to the reset values so that the waiting jobs drain
  cap.set(bench, MTC_BW_BYTES_RESET, MTC_BW_BURST_RESET);
  bench.run(4 * kWindow);
  uint64_t stop = bench.cycle;
  quiesce(bench);

  std::vector<CapBurst> background;
  for (auto& burst : ports.bursts)
    if (burst.cycle < stop) background.push_back(burst);
  std::vector<CapJob> jobs = split_jobs(background);
  BucketModel model(background, jobs, cap, reset_cycle, job_bound);
  model.run(stop);
  CapResult& result = model.result;

  unsigned early = 0, opened = 0;
  uint64_t first_cycle = 0;
  for (auto& burst : background) {
    if (burst.cycle < open_refill) early++;
    if (!first_cycle) first_cycle = burst.cycle;
    if (burst.cycle >= open_refill && burst.cycle < open_refill + kWindow) opened++;
  }
  unsigned not_admissible = 0;
  for (auto& job : jobs) {
    uint64_t from = job.last > 3 * job_bound ? job.last - 3 * job_bound : 0;
    int64_t best = model.best_free(from, job.first);
    if (best < kAdmitBytes) {
      not_admissible++;
      tb_note("bw_cap_exact: %s on slot %u from %llu had at most %lld bytes free before it",
              job.demotion ? "demotion" : "promotion", job.slot, (unsigned long long)job.first, (long long)best);
    }
  }

  std::string trail;
  for (auto& write : cap.writes)
    trail += std::string(" ") + (write.kind == CapWrite::kBytes ? "BW_BYTES" : write.kind == CapWrite::kBurst ?
                                 "BW_BURST" : "MIGRATE") + "=" + std::to_string(write.value) + "@" +
             std::to_string(write.cycle);
  tb_note("bw_cap_exact: writes:%s", trail.c_str());
  tb_note("bw_cap_exact: refills at %llu and %llu, first background burst at %llu, %u bursts before the second "
          "refill and %u in the window after it, %zu jobs in all",
          (unsigned long long)first_refill, (unsigned long long)open_refill, (unsigned long long)first_cycle, early,
          opened, jobs.size());
  auto counters = bench.read_counters();

  TB_CHECK(early == 0, "%u background bursts before cycle %llu, the first at %llu, while the bucket was one byte "
           "short of 7,680", early, (unsigned long long)open_refill, (unsigned long long)first_cycle);
  TB_CHECK(opened > 0, "no background burst in the 1,024 cycles from the refill at %llu that brings the level to "
           "7,680 (first at %llu)", (unsigned long long)open_refill, (unsigned long long)first_cycle);
  TB_CHECK(result.overdrawn == 0, "background bursts overdraw the bucket %u times, first at cycle %llu, by up to "
           "%lld bytes", result.overdrawn, (unsigned long long)result.overdrawn_cycle, (long long)result.overdrawn_by);
  TB_CHECK(not_admissible == 0, "%u background jobs started without 7,680 free bytes", not_admissible);
  TB_CHECK(jobs.size() >= 2, "only %zu background jobs, so the work queued behind the cap did not drain",
           jobs.size());
  TB_CHECK(counters[MTC_CNT_JOB_TIMEOUT] == 0, "JOB_TIMEOUT %u", counters[MTC_CNT_JOB_TIMEOUT]);
  auto log = bench.pop_log();
  for (auto& entry : log)
    tb_note("bw_cap_exact: log code %u source %u page %#llx", entry.code, entry.source,
            (unsigned long long)entry.page);
  TB_CHECK(log.empty(), "%zu errors logged in a run that injects none", log.size());
  bench.on_cycle = nullptr;
  print_stats(bench, "bw_cap_exact");
  bench.audit();
}
