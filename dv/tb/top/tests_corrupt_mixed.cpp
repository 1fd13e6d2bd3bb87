// Read-side corruption and write-response errors in one run
#include "corrupt_runs.h"
#include "mtc_regs.h"

namespace {

bool format_error(unsigned code) {
  return (code >= MTC_ERR_FMT_ZERO_OFFSET && code <= MTC_ERR_FMT_SHORT);
}

class MixedRun {
 public:
  explicit MixedRun(Bench& bench_in) : bench(bench_in), reads(bench_in), writes(bench_in) {}

  Bench& bench;
  CorruptionRun reads;
  WriteRespRun writes;
  size_t mirrored = 0;
  std::map<unsigned, uint64_t> damaged_read;  // job slot, cycle of its last far read over a damaged beat
  unsigned frames_spared = 0;

  void setup();
  void attach();
  void set_injecting(bool on);
  void pop_log(unsigned phase);
  void mirror();
  void flush(const char* when);
  void release_near(unsigned count);
  void check_shared(const std::vector<uint32_t>& counters);

 private:
  bool write_side(const Bench::LogEntry& entry) const;
  bool read_side(const Bench::LogEntry& entry) const;
  bool job_family_page(uint64_t page) const { return writes.job_pages.count(page) || writes.zero_page_set.count(page); }
};

void MixedRun::setup() {
  reads.setup();
  writes.page_offset = 512;
  writes.clear_first = false;
  writes.setup();

  // Frame and far write errors can fail a job of any page, so the read side's pages accept what such a job
  // leaves. A failed promotion poisons without quarantining, so no read-side page expects every access after
  // its first error to fail. Only the persistent far faults keep that rule, and check_quarantined still
  // finds every reported page QUARANTINED in the table.
  for (auto* group : {&reads.churn_pages, &reads.far_pages, &reads.far_fault_pages, &reads.entry_pages})
    for (uint64_t page : *group) {
      auto& info = bench.model.page(page);
      info.job_may_fail = true;
      if (info.quarantined_since == ~0ULL) info.quarantine_on_error = false;
    }
  for (uint64_t page : reads.zero_pages) {
    auto& info = bench.model.page(page);
    info.may_error = true;
    info.quarantine_on_error = false;
  }

  reads.foreign = [this](const Bench::LogEntry& entry) { return write_side(entry); };
  writes.foreign = [this](const Bench::LogEntry& entry) { return read_side(entry); };
}

// Entries that only the write family explains
bool MixedRun::write_side(const Bench::LogEntry& entry) const {
  switch (entry.code) {
    case MTC_ERR_RETIRED:
    case MTC_ERR_ALLOC_DOUBLE_FREE:
    case MTC_ERR_ALLOC_DOUBLE_USE:
    case MTC_ERR_ALLOC_RANGE:
    case MTC_ERR_META_WB_SLVERR: return true;
    case MTC_ERR_NEAR_SLVERR: return entry.source != MTC_SRC_MIGRATE || entry.quarantined;
    case MTC_ERR_HOST_NEAR_SLVERR: return writes.host_page_set.count(entry.page) != 0;
    case MTC_ERR_FAR_SLVERR: return !entry.quarantined;
    default: return false;
  }
}

// Entries that only the read family explains
bool MixedRun::read_side(const Bench::LogEntry& entry) const {
  switch (entry.code) {
    case MTC_ERR_META_UNCORRECTED:
    case MTC_ERR_META_RANGE:
    case MTC_ERR_META_FILL_SLVERR:
    case MTC_ERR_CRC: return true;
    case MTC_ERR_HOST_NEAR_SLVERR: return !writes.host_page_set.count(entry.page);
    case MTC_ERR_FAR_SLVERR: return entry.quarantined || !job_family_page(entry.page);
    case MTC_ERR_NEAR_SLVERR: return entry.source == MTC_SRC_MIGRATE && !job_family_page(entry.page);
    default: return format_error(entry.code);
  }
}

// Both families watch the same memory requests. A job that reads a damaged far beat reports the stream error
// and not a frame write that fails after it, so frame writes of such a job are left alone.
void MixedRun::attach() {
  reads.attach();
  auto read_ar = bench.near.on_ar, read_aw = bench.near.on_aw;
  auto read_done = bench.near.on_write_done;
  writes.attach();
  auto write_ar = bench.near.on_ar, write_aw = bench.near.on_aw;
  auto write_done = bench.near.on_write_done;
  bench.near.on_ar = [read_ar, write_ar](uint8_t id, uint64_t addr, unsigned len) {
    read_ar(id, addr, len);
    write_ar(id, addr, len);
  };
  bench.near.on_aw = [read_aw, write_aw](uint8_t id, uint64_t addr, unsigned len) {
    read_aw(id, addr, len);
    write_aw(id, addr, len);
  };
  bench.near.on_write_done = [read_done, write_done](uint64_t addr, unsigned resp) {
    read_done(addr, resp);
    write_done(addr, resp);
  };

  auto write_far_ar = bench.far.on_ar;
  bench.far.on_ar = [this, write_far_ar](uint8_t id, uint64_t addr, unsigned len) {
    write_far_ar(id, addr, len);
    for (auto& fault : reads.far_faults)
      if (fault.beat_addr >= addr && fault.beat_addr < addr + 32ULL * (len + 1)) damaged_read[id & 3] = bench.cycle;
  };
  writes.frame_may_fail = [this](uint8_t id) {
    auto found = damaged_read.find(id & 3);
    bool clear = found == damaged_read.end() || bench.cycle > found->second + MTC_JOB_TIMEOUT_RESET;
    frames_spared += !clear;
    return clear;
  };
}

void MixedRun::set_injecting(bool on) {
  reads.injecting = writes.injecting = on;
  if (!on) reads.armed_fill_slverr.clear();
}

void MixedRun::mirror() {
  for (; mirrored < reads.log.size(); mirrored++) writes.log.push_back(reads.log[mirrored].entry);
}

void MixedRun::pop_log(unsigned phase) {
  reads.pop_log(phase);
  mirror();
}

void MixedRun::flush(const char* when) {
  uint32_t status = bench.command(MTC_OP_FLUSH);
  TB_CHECK(!(status & MTC_CMD_STATUS_ERROR), "FLUSH %s ended with an error (CMD_STATUS %#x)", when, status);
}

// Frees of many frames at once, more than the prefetch takes, so the allocator writes its frame ring. The
// released pages are ZERO from then on, and their zero fills can fail like those of the ZERO group.
void MixedRun::release_near(unsigned count) {
  unsigned released = 0;
  for (uint64_t page : writes.churn_pages) {
    if (released == count) break;
    EntryFields fields = unpack_fields(secded_decode(bench.read_raw_entry(page)).corrected);
    if (fields.state != kNear) continue;
    uint32_t status = bench.command(MTC_OP_RELEASE, page);
    TB_CHECK(!(status & MTC_CMD_STATUS_ERROR), "RELEASE of page %#llx ended with an error (CMD_STATUS %#x)",
             (unsigned long long)page, status);
    bench.model.release(page, bench.cycle);
    auto& info = bench.model.page(page);
    info.may_error = true;
    info.quarantine_on_error = false;
    writes.zero_page_set.insert(page);
    released++;
  }
  bench.run(5000);
  tb_note("corrupt_mixed: %u NEAR pages released after the storm, %u ring writes seen so far", released,
          writes.ring_seen);
}

// Reports that either family can cause, counted against both
void MixedRun::check_shared(const std::vector<uint32_t>& counters) {
  unsigned migrate_near = 0, far_write = 0;
  for (auto& item : reads.log) {
    const auto& entry = item.entry;
    migrate_near += entry.code == MTC_ERR_NEAR_SLVERR && entry.source == MTC_SRC_MIGRATE;
    far_write += entry.code == MTC_ERR_FAR_SLVERR && !entry.quarantined;
  }
  unsigned failed_jobs = reads.migrate_slverr + unsigned(writes.frame_failed.size());
  tb_note("corrupt_mixed: migration NEAR_SLVERR %u for %u failed demotion reads and %zu failed frame writes "
          "(PREEMPT %u, %u frame writes spared after a damaged far read), FAR_SLVERR on writes %u for %zu failed "
          "far writes",
          migrate_near, reads.migrate_slverr, writes.frame_failed.size(), counters[MTC_CNT_PREEMPT], frames_spared,
          far_write, writes.far_failed.size());
  TB_CHECK(migrate_near <= failed_jobs && migrate_near + counters[MTC_CNT_PREEMPT] >= failed_jobs,
           "%u migration NEAR_SLVERR reports for %u failed demotion reads, %zu failed frame writes and %u "
           "preemptions", migrate_near, reads.migrate_slverr, writes.frame_failed.size(), counters[MTC_CNT_PREEMPT]);
  TB_CHECK(far_write <= writes.far_failed.size(), "%u unquarantined FAR_SLVERR reports for %zu failed far writes",
           far_write, writes.far_failed.size());

  // Every kind of fault must have been met in this run
  unsigned ring = 0, bitmap = 0, entries = 0, fills = 0, far_beats = 0;
  for (auto& burst : writes.alloc_failed) {
    unsigned cls;
    ring += writes.class_of_ring(burst.addr, cls);
  }
  bitmap = unsigned(writes.alloc_failed.size()) - ring;
  for (auto& damage : reads.damages) {
    entries += damage.stored && damage.consumed;
    fills += !damage.stored && damage.delivered;
  }
  for (auto& [line, fired] : reads.fired_fill_slverr) fills += fired;
  for (auto& fault : reads.far_faults) far_beats += fault.hits > 0;
  unsigned host_reads = 0;
  for (auto& [page, injected] : reads.host_slverr_by_page) host_reads += injected;
  struct Kind {
    const char* name;
    size_t seen;
  } kinds[] = {{"host line write", writes.host_failed.size()}, {"frame write", writes.frame_failed.size()},
               {"far write", writes.far_failed.size()},         {"metadata write-back", writes.writeback_failed.size()},
               {"ring write", ring},                            {"bitmap write", bitmap},
               {"entry in the table", entries},                 {"fill", fills},
               {"far beat", far_beats},                         {"near read", host_reads + reads.migrate_slverr}};
  std::string tally;
  for (auto& kind : kinds) tally += std::string(" ") + kind.name + " " + std::to_string(kind.seen) + ",";
  tally.pop_back();
  tb_note("corrupt_mixed: faults that took effect:%s", tally.c_str());
  for (auto& kind : kinds) TB_CHECK(kind.seen > 0, "no %s fault took effect in this run", kind.name);
}

}  // namespace

// Entry, fill, far-beat and near read faults together with failed write responses of every kind
TOP_TEST(corrupt_mixed) {
  const unsigned rounds = unsigned(bench.args.num("rounds", 12));
  Layout& layout = bench.model.layout;
  layout.page_count = 8192;
  layout.frame_count = 512;
  MixedRun run(bench);
  run.reads.trace = run.writes.trace = bench.args.has("trace_corrupt");

  // Far write errors are rarer here than in the write-response test, because half the traffic goes to the read
  // side's pages. Host line writes to frames with an owner and bitmap writes are few in a run this long, and at
  // the write-response test's rates a seed could see none fail (host line writes did, on seed 3 at 60 in 1,000).
  run.writes.host_rate = 200;
  run.writes.far_rate = 200;
  run.writes.bitmap_rate = 150;
  run.setup();
  run.attach();
  bench.start(true);
  sweep_demoting(bench, 400);
  run.set_injecting(true);

  for (unsigned round = 0; round < rounds; round++) {
    for (unsigned i = 0, n = bench.rng.below(3); i < n; i++)
      run.reads.damage_entry(run.reads.entry_pages[bench.rng.below(unsigned(run.reads.entry_pages.size()))], false);
    if (bench.rng.chance(30)) run.reads.arm_fill_slverr();
    run.reads.traffic_round(24);
    run.writes.traffic_round(24);
    run.reads.settle();
    run.pop_log(0);
    bench.run(bench.rng.below(3000));

    // A quiet spell for the sweep, then write-backs of everything dirty while they can still fail
    if (round % 4 == 3) {
      bench.run(15000);
      run.flush("under write-back errors");
      run.pop_log(0);
    }

    // A demotion storm, an audit with many pages FAR, then a read of every page of the write side, so that
    // freed frames and slots spill to the rings
    if (round == rounds / 2) {
      uint32_t frames = uint32_t(layout.frame_count);
      bench.apb_write(MTC_HIGH_WATERMARK, frames);
      bench.apb_write(MTC_LOW_WATERMARK, frames);
      bench.apb_write(MTC_SWEEP_INTERVAL, 1);
      bench.run(unsigned(bench.args.num("storm", 60000)));
      bench.enable(true, false);
      bench.run(20000);
      bench.audit();
      run.release_near(40);
      run.pop_log(0);
      sweep_demoting(bench, 400);
      bench.apb_write(MTC_HIGH_WATERMARK, frames);
      bench.apb_write(MTC_LOW_WATERMARK, 0);
      run.writes.touch_all();
      run.pop_log(0);
      sweep_demoting(bench, 400);
    }
  }

  // Quiesce, then account for both families
  run.set_injecting(false);
  bench.enable(true, false);
  bench.run(20000);
  bench.drain(400000);
  run.flush("after the run");
  run.pop_log(0);
  auto counters = bench.read_counters();
  run.reads.check_random_phase(counters);
  run.reads.force_present(counters);
  run.mirror();
  run.reads.read_far_faults();
  run.mirror();
  run.writes.read_back();
  run.flush("after the read-back");
  run.pop_log(2);

  counters = bench.read_counters();
  run.reads.check_totals();
  run.writes.check_log(counters);
  run.writes.check_host_pages();
  run.writes.check_job_pages();
  run.writes.check_table();
  run.check_shared(counters);
  print_stats(bench, "corrupt_mixed");
  tb_note("corrupt_mixed: %llu lines of failed host writes, %llu of them settled by a later read",
          (unsigned long long)bench.model.stats.uncertain, (unsigned long long)bench.model.stats.resolved);
  bench.audit();
  run.reads.check_quarantined();
}
