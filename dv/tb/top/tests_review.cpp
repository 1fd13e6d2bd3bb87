#include <lz4.h>

#include <algorithm>
#include <cstdio>
#include <set>
#include <stdexcept>

#include "Vmtc_top.h"
#include "mtc_regs.h"
#include "races.h"

namespace {

constexpr unsigned kSourceMigrate = 3;
constexpr unsigned kBackgroundBit = 4;
constexpr uint64_t kWindow = 1024;
constexpr uint64_t kStreamBound = 1200;
constexpr uint64_t kFarLatencyTarget = 420;

// Bursts at the memory ports, each taken in the cycle its VALID is first asserted
struct PortBurst {
  uint64_t cycle;
  bool far, write;
  uint8_t id;
  uint64_t addr;
  unsigned bytes;
  bool migration() const { return far || (id >> 6) == kSourceMigrate; }
  bool background() const { return migration() && (id & kBackgroundBit); }
  bool frame_write() const { return !far && write && (id >> 6) == kSourceMigrate && ((id >> 4) & 3) == 0; }
  bool frame_read() const { return !far && !write && (id >> 6) == kSourceMigrate && ((id >> 4) & 3) == 1; }
  unsigned slot() const { return id & 3; }
};

struct PortMonitor {
  std::vector<PortBurst> bursts;
  std::function<void(const PortBurst&)> on_burst;
  bool pending[4] = {};
  bool far_aw_waiting = false;

  void attach(Bench& bench) {
    bench.on_cycle = [this, &bench] { sample(bench); };
  }

  void channel(Bench& bench, unsigned index, bool valid, bool ready, uint8_t id, uint64_t addr, unsigned len,
               bool far, bool write) {
    if (valid && !pending[index]) {
      bursts.push_back(PortBurst{bench.cycle, far, write, id, addr, (len + 1) * (far ? 32u : 64u)});
      if (on_burst) on_burst(bursts.back());
    }
    pending[index] = valid && !ready;
  }

  void sample(Bench& bench) {
    Vmtc_top* t = bench.top;
    channel(bench, 0, t->near_arvalid_o, t->near_arready_i, t->near_arid_o, t->near_araddr_o, t->near_arlen_o, false,
            false);
    channel(bench, 1, t->near_awvalid_o, t->near_awready_i, t->near_awid_o, t->near_awaddr_o, t->near_awlen_o, false,
            true);
    channel(bench, 2, t->far_arvalid_o, t->far_arready_i, t->far_arid_o, t->far_araddr_o, t->far_arlen_o, true, false);
    channel(bench, 3, t->far_awvalid_o, t->far_awready_i, t->far_awid_o, t->far_awaddr_o, t->far_awlen_o, true, true);
    far_aw_waiting = pending[3];
  }

  uint64_t background_bytes(uint64_t from, uint64_t to = ~0ULL) const {
    uint64_t total = 0;
    for (auto& burst : bursts)
      if (burst.background() && burst.cycle >= from && burst.cycle < to) total += burst.bytes;
    return total;
  }
};

std::vector<std::shared_ptr<PageBytes>> compressible(unsigned count, int longest = int(kStreamMax)) {
  std::vector<std::shared_ptr<PageBytes>> pages;
  for (auto& page : corpus_pages()) {
    if (page.kind != PageClass::Elf && page.kind != PageClass::Python) continue;
    auto bytes = std::make_shared<PageBytes>(page.bytes);
    int length = lz4_length(*bytes);
    if (length > 0 && length <= longest) pages.push_back(bytes);
    if (pages.size() == count) break;
  }
  TB_CHECK(pages.size() == count, "corpus has only %zu compressible pages", pages.size());
  return pages;
}

// Sequences of an LZ4 block, one per token
unsigned lz4_sequences(const std::vector<uint8_t>& block) {
  size_t at = 0;
  unsigned sequences = 0;
  auto length = [&](unsigned nibble) {
    size_t total = nibble;
    if (nibble == 15)
      while (at < block.size()) {
        uint8_t more = block[at++];
        total += more;
        if (more != 255) break;
      }
    return total;
  };
  while (at < block.size()) {
    uint8_t token = block[at++];
    sequences++;
    at += length(token >> 4);
    if (at >= block.size()) break;
    at += 2;
    length(token & 15);
  }
  return sequences;
}

std::vector<uint8_t> lz4_block(const PageBytes& page) {
  std::vector<uint8_t> out(LZ4_compressBound(4096));
  int length = LZ4_compress_default(reinterpret_cast<const char*>(page.data()), reinterpret_cast<char*>(out.data()),
                                    4096, int(out.size()));
  out.resize(length > 0 ? size_t(length) : 0);
  return out;
}

uint64_t median(std::vector<uint64_t> values) {
  std::sort(values.begin(), values.end());
  return values.empty() ? 0 : values[values.size() / 2];
}

uint64_t largest(const std::vector<uint64_t>& values) {
  return values.empty() ? 0 : *std::max_element(values.begin(), values.end());
}

uint32_t job_timeout(Bench& bench) { return uint32_t(bench.args.num("job_timeout", MTC_JOB_TIMEOUT_RESET)); }

void expect_clean_log(Bench& bench, const char* name) {
  auto log = bench.pop_log();
  for (auto& entry : log)
    tb_note("%s: log code %u source %u page %#llx syndrome %#x", name, entry.code, entry.source,
            (unsigned long long)entry.page, entry.syndrome);
  TB_CHECK(log.empty(), "%s: %zu errors logged in a run that injects none", name, log.size());
}

}  // namespace

// R3-5: BW_BURST below one admission, then BW_BYTES 0, while the sweep promotes referenced pages
TOP_TEST(bw_lock_wait) {
  Layout& l = bench.model.layout;
  l.page_count = 256;
  l.frame_count = 128;
  bench.clear_table();
  preload_near_range(bench, 0, 8);
  auto contents = compressible(32);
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

// R3-3: full-line host writes saturate the near AW channel while background promotions decode, and demand
// reads of other FAR pages arrive in the middle of those decodes
TOP_TEST(bg_promote_under_writes) {
  Layout& l = bench.model.layout;
  l.page_count = 512;
  l.frame_count = 192;
  bench.clear_table();
  preload_near_range(bench, 0, 32);
  auto contents = compressible(54);
  std::map<uint64_t, uint64_t> page_of_sector;
  std::set<uint64_t> background_pages, demand_pages;
  for (unsigned i = 0; i < 48; i++) {
    auto loaded = bench.preload_far(100 + i, contents[i], i % 3 == 2);
    mark_referenced(bench, loaded.page);
    page_of_sector[loaded.sector] = loaded.page;
    background_pages.insert(loaded.page);
  }
  std::vector<uint64_t> demands;
  for (unsigned i = 0; i < 6; i++) {
    auto loaded = bench.preload_far(200 + i, contents[48 + i]);
    page_of_sector[loaded.sector] = loaded.page;
    demand_pages.insert(loaded.page);
    demands.push_back(loaded.page);
  }
  // A short near latency lets 32 single-line writes keep the near AW channel busy every cycle
  bench.near.config.latency_min = bench.near.config.latency_max = 16;
  bench.near.config.ready_percent = 100;
  bench.start();
  bench.host.config.valid_percent = 100;
  bench.host.config.bready_percent = 100;
  bench.host.config.rready_percent = 100;

  // Background streams from their first far AR to the AW of their last frame line
  struct Stream {
    uint64_t page, start, end = 0;
  };
  std::vector<Stream> streams;
  int running[4] = {-1, -1, -1, -1};
  unsigned wrong_bit = 0;
  PortMonitor ports;
  ports.on_burst = [&](const PortBurst& burst) {
    if (burst.far && !burst.write) {
      auto found = page_of_sector.find(burst.addr / kSectorBytes);
      if (found == page_of_sector.end()) return;
      bool background = background_pages.count(found->second) != 0;
      if (bool(burst.id & kBackgroundBit) != background) wrong_bit++;
      if (burst.addr % kSectorBytes) return;
      running[burst.slot()] = background ? int(streams.size()) : -1;
      if (background) streams.push_back(Stream{found->second, burst.cycle});
    } else if (burst.frame_write() && burst.background() && (burst.addr % 4096) + burst.bytes == 4096) {
      int index = running[burst.slot()];
      if (index >= 0 && !streams[size_t(index)].end) streams[size_t(index)].end = burst.cycle;
      running[burst.slot()] = -1;
    }
  };
  ports.attach(bench);
  uint64_t storm_cycles = 0, aw_busy = 0;
  auto sample_ports = bench.on_cycle;
  bench.on_cycle = [&] {
    sample_ports();
    if (!bench.host.idle()) {
      storm_cycles++;
      aw_busy += bench.top->near_awvalid_o;
    }
  };
  auto decoding = [&] {
    for (int index : running)
      if (index >= 0) return true;
    return false;
  };

  set_policy(bench, 0, 0, 100, 0x100000, 0x100000);
  bench.enable(true, true);

  unsigned round = 0, overlapped = 0;
  std::vector<uint64_t> latencies;
  std::vector<HostTxnPtr> demand_reads;
  for (uint64_t page : demands) {
    for (unsigned i = 0; i < 1500; i++, round++)
      bench.host.push(line_write(bench.rng, uint8_t(round % 16), round % 32, bench.rng.below(64), 1));
    bench.run_until(decoding, 20000, "a background promotion to start its stream");
    bench.run(bench.rng.range(60, 250));
    overlapped += decoding();
    auto read = line_read(uint8_t(64 + page % 64), page, 0, 64);
    demand_reads.push_back(read);
    bench.host.push(read);
    bench.run_until([&] { return read->done; }, 40000, "the demand read of a FAR page");
    latencies.push_back(read->done_cycle - read->accept_cycle);
  }
  bench.drain(400000);
  // A preempted promotion leaves its page FAR, so it may come back on a later turn or not at all
  const size_t expected = background_pages.size() + demands.size();
  uint64_t start = bench.cycle;
  while (read_counter(bench, MTC_CNT_PROMOTION) + read_counter(bench, MTC_CNT_PREEMPT) < expected &&
         bench.cycle - start < 60000)
    bench.run(500);
  quiesce(bench);

  std::vector<uint64_t> stream_times;
  unsigned unfinished = 0;
  for (auto& stream : streams) {
    if (!stream.end) {
      unfinished++;
      continue;
    }
    stream_times.push_back(stream.end - stream.start);
  }
  auto counters = bench.read_counters();
  std::string demand_text;
  for (uint64_t latency : latencies) demand_text += " " + std::to_string(latency);
  tb_note("bg_promote_under_writes: %u single-line host writes, near AWVALID high in %.1f%% of the cycles with host "
          "traffic, demand reads AR to last beat:%s (%u of %zu issued while a background stream was running)",
          round, 100.0 * double(aw_busy) / double(std::max<uint64_t>(storm_cycles, 1)), demand_text.c_str(),
          overlapped, demands.size());
  tb_note("bg_promote_under_writes: %zu background streams ended, far AR to last frame line median %llu max %llu, "
          "%u abandoned, PROMOTION %u PREEMPT %u JOB_TIMEOUT %u",
          stream_times.size(), (unsigned long long)median(stream_times), (unsigned long long)largest(stream_times),
          unfinished, counters[MTC_CNT_PROMOTION], counters[MTC_CNT_PREEMPT], counters[MTC_CNT_JOB_TIMEOUT]);
  TB_CHECK(overlapped > 0, "no demand read met a running background stream, so the case was not reached");
  TB_CHECK(wrong_bit == 0, "%u far reads carry the wrong background bit for their job", wrong_bit);
  for (size_t i = 0; i < latencies.size(); i++)
    TB_CHECK(latencies[i] <= kStreamBound, "demand read of page %llu took %llu cycles from AR, bound %llu",
             (unsigned long long)demand_reads[i]->page(), (unsigned long long)latencies[i],
             (unsigned long long)kStreamBound);
  for (auto& stream : streams)
    TB_CHECK(!stream.end || stream.end - stream.start <= kStreamBound,
             "background stream of page %llu took %llu cycles from its far AR to its last frame line, bound %llu",
             (unsigned long long)stream.page, (unsigned long long)(stream.end - stream.start),
             (unsigned long long)kStreamBound);
  TB_CHECK(!stream_times.empty(), "no background stream ended");
  TB_CHECK(counters[MTC_CNT_JOB_TIMEOUT] == 0, "JOB_TIMEOUT %u", counters[MTC_CNT_JOB_TIMEOUT]);
  TB_CHECK(counters[MTC_CNT_PROMOTION] >= demands.size() && counters[MTC_CNT_PROMOTION] <= expected &&
               counters[MTC_CNT_PROMOTION] + counters[MTC_CNT_PREEMPT] >= expected,
           "PROMOTION %u PREEMPT %u for %zu pages", counters[MTC_CNT_PROMOTION], counters[MTC_CNT_PREEMPT], expected);
  expect_clean_log(bench, "bg_promote_under_writes");
  bench.on_cycle = nullptr;
  print_stats(bench, "bg_promote_under_writes");
  bench.audit();
}

// R3-4: demotions while the far tier holds AWREADY low for a long stretch
TOP_TEST(demote_far_stall) {
  Layout& l = bench.model.layout;
  l.page_count = 128;
  l.frame_count = 64;
  bench.clear_table();
  // Pages well inside 7 sectors, so the block's own compressor does not mark any incompressible
  auto contents = compressible(16, 2400);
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

// R3-1: the far-page latency of perf_far_latency on the ELF pages whose LZ4_compress_default blocks hold the
// most sequences
TOP_TEST(perf_far_latency_dense) {
  CorpusOptions options;
  options.elf_pages = bench.args.num("elf_pages", 1024);
  options.python_pages = 0;
  options.zero_pages = options.random_pages = options.repeat_pages = 0;
  std::vector<Page> corpus;
  try {
    corpus = build_corpus(options);
  } catch (const std::exception& error) {
    tb_fail("%s", error.what());
  }
  struct Dense {
    const Page* page;
    unsigned sequences;
    size_t length;
  };
  std::vector<Dense> ranked;
  std::set<std::array<uint8_t, 4096>> seen;
  for (auto& page : corpus) {
    if (!seen.insert(page.bytes).second) continue;
    auto block = lz4_block(page.bytes);
    if (block.empty() || block.size() > kStreamMax) continue;
    ranked.push_back(Dense{&page, lz4_sequences(block), block.size()});
  }
  std::sort(ranked.begin(), ranked.end(), [](const Dense& a, const Dense& b) {
    return a.sequences != b.sequences ? a.sequences > b.sequences : a.page->source < b.page->source;
  });
  const unsigned count = unsigned(bench.args.num("pages", 16));
  TB_CHECK(ranked.size() >= count, "only %zu compressible ELF pages", ranked.size());
  unsigned typical = ranked[ranked.size() / 2].sequences;
  ranked.resize(count);
  std::string counts;
  for (auto& dense : ranked) counts += " " + std::to_string(dense.sequences) + "/" + std::to_string(dense.length);
  tb_note("perf_far_latency_dense: %zu ELF pages, median %u sequences, the %u with the most (sequences/stream "
          "bytes):%s",
          corpus.size(), typical, count, counts.c_str());

  // Every page twice: one copy is served once to warm its entry, the other stays cold
  const unsigned near_pages = 2 * count + 8;
  bench.model.layout.frame_count = near_pages;
  bench.clear_table();
  preload_near_range(bench, 0, near_pages);
  std::vector<uint64_t> warm_pages, cold_pages;
  for (unsigned i = 0; i < count; i++) {
    auto bytes = std::make_shared<PageBytes>(ranked[i].page->bytes);
    bench.preload_far(256 + i, bytes);
    warm_pages.push_back(256 + i);
    bench.preload_far(512 + i, bytes);
    cold_pages.push_back(512 + i);
  }
  for (MemModel* memory : {&bench.near, &bench.far}) {
    memory->config.latency_min = memory->config.latency_max = 60;
    memory->config.ready_percent = 100;
  }
  bench.start();
  bench.host.config.valid_percent = 100;
  bench.host.config.rready_percent = 100;
  bench.host.config.bready_percent = 100;

  struct Marks {
    uint64_t fill = 0, far_ar = 0, far_first = 0, far_last = 0, line = 0;
  } marks;
  bench.near.on_last_r = [&](uint8_t id, uint64_t, unsigned) {
    if ((id >> 6) == 0) marks.fill = tb_cycle();
  };
  bench.near.on_aw = [&](uint8_t id, uint64_t addr, unsigned len) {
    if ((id >> 6) == kSourceMigrate && addr % 4096 + 64 * (len + 1) == 4096) marks.line = tb_cycle();
  };
  bench.far.on_ar = [&](uint8_t, uint64_t, unsigned) {
    if (!marks.far_ar) marks.far_ar = tb_cycle();
  };
  bench.far.on_first_r = [&](uint8_t, uint64_t, uint64_t) {
    if (!marks.far_first) marks.far_first = tb_cycle();
  };
  bench.far.on_last_r = [&](uint8_t, uint64_t, unsigned) { marks.far_last = tb_cycle(); };

  constexpr unsigned kStages = 6;
  static const char* const stage_names[kStages] = {"AR to fill", "fill to far AR", "far AR to first beat",
                                                    "first beat to line 63", "last beat to line 63", "line 63 to R"};
  struct Split {
    std::vector<uint64_t> totals;
    std::vector<uint64_t> stage[kStages];
    uint64_t worst = 0, worst_page = 0;
    uint64_t worst_stage[kStages] = {};
  } hit, miss;
  auto measure = [&](uint64_t page, Split& split) {
    auto read = line_read(uint8_t(page), page, 63, 1);
    marks = Marks{};
    bench.host.push(read);
    bench.drain();
    TB_CHECK(read->rresp[0] == kOkay && !read->rpoison[0], "read of page %llu answered %u", (unsigned long long)page,
             read->rresp[0]);
    uint64_t total = read->first_cycle - read->accept_cycle;
    split.totals.push_back(total);
    uint64_t fill = std::max(marks.fill, read->accept_cycle);
    uint64_t values[kStages] = {fill - read->accept_cycle,        marks.far_ar - fill,
                                marks.far_first - marks.far_ar,   marks.line - marks.far_first,
                                marks.line - marks.far_last,      read->first_cycle - marks.line};
    bool complete = marks.far_ar && marks.far_first && marks.line;
    for (unsigned i = 0; complete && i < kStages; i++) split.stage[i].push_back(values[i]);
    if (total >= split.worst) {
      split.worst = total;
      split.worst_page = page;
      for (unsigned i = 0; i < kStages; i++) split.worst_stage[i] = complete ? values[i] : 0;
    }
  };
  auto print = [&](const char* what, const Split& split) {
    std::string text;
    for (unsigned i = 0; i < kStages; i++) {
      char part[96];
      std::snprintf(part, sizeof part, "%s%s %llu/%llu/%llu", i ? ", " : "", stage_names[i],
                    (unsigned long long)median(split.stage[i]), (unsigned long long)largest(split.stage[i]),
                    (unsigned long long)split.worst_stage[i]);
      text += part;
    }
    tb_note("perf_far_latency_dense: %s: AR to first beat of line 63 max %llu (page %llu) median %llu (target %llu)",
            what, (unsigned long long)split.worst, (unsigned long long)split.worst_page,
            (unsigned long long)median(split.totals), (unsigned long long)kFarLatencyTarget);
    tb_note("perf_far_latency_dense: %s, median/max/in the slowest read: %s", what, text.c_str());
  };

  // Serve jobs warm the entries, then every frame is released and the pages are promoted
  for (uint64_t page : warm_pages) {
    bench.host.push(line_read(1, page, 0, 1));
    bench.drain();
  }
  for (uint64_t page = 0; page < near_pages; page++) {
    bench.command(MTC_OP_RELEASE, page);
    bench.model.release(page, bench.cycle);
  }
  bench.run_until([&] { return bench.apb_read(MTC_FREE_FRAMES) == near_pages; }, 20000, "released frames to return");
  for (uint64_t page : warm_pages) measure(page, hit);
  for (uint64_t page : cold_pages) measure(page, miss);
  bench.near.on_last_r = nullptr;
  bench.near.on_aw = nullptr;
  bench.far.on_ar = nullptr;
  bench.far.on_first_r = nullptr;
  bench.far.on_last_r = nullptr;

  print("promotion, metadata hit", hit);
  print("promotion, metadata miss", miss);
  auto counters = bench.read_counters();
  tb_note("perf_far_latency_dense: SERVE %u PROMOTION %u", counters[MTC_CNT_SERVE], counters[MTC_CNT_PROMOTION]);
  TB_CHECK(counters[MTC_CNT_SERVE] >= count, "the warm-up reads were not served (SERVE %u)", counters[MTC_CNT_SERVE]);
  TB_CHECK(counters[MTC_CNT_PROMOTION] == 2 * count, "PROMOTION %u, expected %u", counters[MTC_CNT_PROMOTION],
           2 * count);
  TB_CHECK(miss.worst <= kFarLatencyTarget, "last line took %llu cycles with a metadata miss (page %llu)",
           (unsigned long long)miss.worst, (unsigned long long)miss.worst_page);
  TB_CHECK(hit.worst <= kFarLatencyTarget, "last line took %llu cycles with a metadata hit (page %llu)",
           (unsigned long long)hit.worst, (unsigned long long)hit.worst_page);
  bench.audit();
}
