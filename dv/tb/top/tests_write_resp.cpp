#include <lz4.h>

#include <algorithm>
#include <deque>
#include <functional>

#include "corrupt_runs.h"
#include "mtc_regs.h"

namespace {

constexpr unsigned kUnitMeta = 0;
constexpr unsigned kUnitHost = 1;
constexpr unsigned kUnitAlloc = 2;
constexpr unsigned kUnitMigrate = 3;

unsigned unit_of(uint8_t near_id) { return near_id >> 6; }
bool frame_write(uint8_t near_id) { return unit_of(near_id) == kUnitMigrate && ((near_id >> 4) & 3) == 0; }

std::vector<std::shared_ptr<PageBytes>> packable(unsigned count) {
  std::vector<std::shared_ptr<PageBytes>> pages;
  for (auto& page : corpus_pages()) {
    if (page.kind != PageClass::Elf && page.kind != PageClass::Python) continue;
    std::vector<char> out(LZ4_compressBound(4096));
    int length = LZ4_compress_default(reinterpret_cast<const char*>(page.bytes.data()), out.data(), 4096,
                                      int(out.size()));
    if (length > 0 && length <= int(kStreamMax)) pages.push_back(std::make_shared<PageBytes>(page.bytes));
  }
  TB_CHECK(!pages.empty(), "corpus has no compressible page");
  std::vector<std::shared_ptr<PageBytes>> picked;
  for (unsigned i = 0; i < count; i++) picked.push_back(pages[i % pages.size()]);
  return picked;
}

}  // namespace

void WriteRespRun::setup() {
  if (clear_first) bench.clear_table();
  auto contents = packable(120);
  unsigned next_content = 0;

  // Incompressible pages keep their frame, so a host burst to that frame names its page. The groups share
  // cache sets 0 to 47, so entries are evicted and written back under traffic.
  for (uint64_t page = page_offset; page < page_offset + 32; page++) {
    frame_owner[bench.preload_near(page, random_page(bench.rng))] = page;
    bench.model.page(page).write_may_fail = true;
    host_pages.push_back(page);
    host_page_set.insert(page);
  }
  for (uint64_t page = page_offset + 1024; page < page_offset + 1072; page++) {
    bench.preload_near(page, contents[next_content++ % contents.size()]);
    churn_pages.push_back(page);
  }
  for (uint64_t page = page_offset + 2048; page < page_offset + 2080; page++) {
    bench.preload_zero(page);
    zero_pages.push_back(page);
  }
  for (uint64_t page = page_offset + 3072; page < page_offset + 3120; page++) {
    bench.preload_far(page, contents[next_content++ % contents.size()], page % 3 == 0);
    far_pages.push_back(page);
  }
  for (uint64_t page = page_offset + 4096; page < page_offset + 4144; page++) {
    bench.preload_near(page, contents[next_content++ % contents.size()]);
    churn_pages.push_back(page);
  }

  // A failed zero fill quarantines its page, which the final checks follow up
  for (uint64_t page : zero_pages) {
    auto& info = bench.model.page(page);
    info.may_error = true;
    info.quarantine_on_error = false;
    zero_page_set.insert(page);
  }
  for (auto* group : {&churn_pages, &far_pages})
    for (uint64_t page : *group) {
      bench.model.page(page).job_may_fail = true;
      job_pages.insert(page);
    }
  for (auto* group : {&host_pages, &churn_pages, &zero_pages, &far_pages})
    pool.insert(pool.end(), group->begin(), group->end());
}

unsigned WriteRespRun::pick_error() { return bench.rng.chance(30) ? kDecerr : kSlverr; }

bool WriteRespRun::class_of_ring(uint64_t addr, unsigned& cls) const {
  uint64_t base = layout.ring_base + 128;
  for (unsigned c = 0; c < 8; c++) {
    uint64_t end = base + 64 * ((slots(c) + 15) / 16);
    if (addr >= base && addr < end) {
      cls = c;
      return true;
    }
    base = end;
  }
  return false;
}

bool WriteRespRun::class_of_bitmap(uint64_t addr, unsigned& cls, uint64_t& first_slot) const {
  uint64_t base = layout.bitmap_base;
  for (unsigned c = 0; c < 8; c++) {
    uint64_t end = base + 64 * ((slots(c) + 511) / 512);
    if (addr >= base && addr < end) {
      cls = c;
      first_slot = 8 * (addr - base);
      return true;
    }
    base = end;
  }
  return false;
}

// Retired frames and sectors must never be read or written again by anyone but the job that failed
void WriteRespRun::check_not_retired(unsigned port, uint8_t id, uint64_t addr, unsigned len, const char* what) {
  if (port == 0) {
    if (addr < layout.frame_base || addr >= layout.frame_base + 4096 * layout.frame_count) return;
    uint64_t frame = (addr - layout.frame_base) / 4096;
    auto found = retired_frames.find(frame);
    TB_CHECK(found == retired_frames.end(), "near %s ID %#x at %#llx reaches frame %llu, retired at cycle %llu", what,
             id, (unsigned long long)addr, (unsigned long long)frame, (unsigned long long)found->second);
    return;
  }
  for (uint64_t sector = addr / kSectorBytes; sector <= (addr + 32ULL * len) / kSectorBytes; sector++) {
    auto found = retired_sectors.find(sector);
    TB_CHECK(found == retired_sectors.end(), "far %s ID %#x at %#llx reaches sector %llu, retired at cycle %llu",
             what, id, (unsigned long long)addr, (unsigned long long)sector, (unsigned long long)found->second);
  }
}

void WriteRespRun::near_burst(uint8_t id, uint64_t addr, unsigned len, const std::vector<std::vector<uint8_t>>& strobe,
                              unsigned& resp, bool& land) {
  if ((!injecting && !arm_frame) || resp != kOkay) return;
  unsigned unit = unit_of(id);
  if (!injecting && !frame_write(id)) return;
  uint64_t table_end = layout.table_base + 16 * layout.page_count;
  uint64_t frames_end = layout.frame_base + 4096 * layout.frame_count;
  FailedBurst failed{id, addr, len, kOkay, false, bench.cycle};

  // Metadata write-back, failed at most three times in a row so it never gives up on its table block
  if (unit == kUnitMeta && addr >= layout.table_base && addr < table_end) {
    unsigned first = 0;
    while (first < 64 && !strobe[0][first]) first++;
    uint64_t entry = addr + (first & ~15u);
    auto& left = writeback_left[entry];
    if (left == 0 && writeback_retry.erase(entry)) return;
    if (left == 0 && bench.rng.below(1000) >= writeback_rate) return;
    if (left == 0) left = 1 + bench.rng.below(3);
    left--;
    if (left == 0) writeback_retry.insert(entry);
    failed.resp = resp = kSlverr;
    failed.land = land = bench.rng.chance(50);
    writeback_failed.push_back(failed);
    open_by_addr[0][addr].push_back(&writeback_failed.back());
    if (trace)
      tb_note("%llu write_resp: SLVERR on the write-back of entry %#llx", (unsigned long long)bench.cycle,
              (unsigned long long)entry);
    return;
  }

  if (unit == kUnitHost && addr >= layout.frame_base && addr < frames_end) {
    auto owner = frame_owner.find((addr - layout.frame_base) / 4096);
    if (owner == frame_owner.end() || bench.rng.below(1000) >= host_rate) return;
    failed.resp = resp = pick_error();
    failed.land = land = resp == kSlverr && bench.rng.chance(40);
    failed.page = owner->second;
    host_failed.push_back(failed);
    open_by_addr[0][addr].push_back(&host_failed.back());
  } else if (frame_write(id) && addr >= layout.frame_base && addr < frames_end) {
    // One failure per job, so each one is a report and a retire of its own
    if (arm_frame)
      arm_frame = false;
    else if (bench.cycle < quiet_until[0][id & 7] || bench.rng.below(1000) >= frame_rate)
      return;
    else if (frame_may_fail && !frame_may_fail(id))
      return;
    quiet_until[0][id & 7] = bench.cycle + 4000;
    failed.resp = resp = pick_error();
    failed.land = land = bench.rng.chance(50);
    frame_failed.push_back(failed);
    open_by_addr[0][addr].push_back(&frame_failed.back());
  } else if (unit == kUnitAlloc) {
    unsigned cls;
    uint64_t first_slot;
    bool ring = class_of_ring(addr, cls);
    if (!ring && !class_of_bitmap(addr, cls, first_slot)) return;
    ring_seen += ring;
    if (bench.rng.below(1000) >= (ring ? ring_rate : bitmap_rate)) return;
    failed.resp = resp = pick_error();
    failed.land = land = bench.rng.chance(50);
    alloc_failed.push_back(failed);
    open_by_addr[0][addr].push_back(&alloc_failed.back());
  } else {
    return;
  }
  if (trace)
    tb_note("%llu write_resp: near %s ID %#x at %#llx len %u, data %s", (unsigned long long)bench.cycle,
            resp == kSlverr ? "SLVERR" : "DECERR", id, (unsigned long long)addr, len, land ? "stored" : "dropped");
}

void WriteRespRun::far_burst(uint8_t id, uint64_t addr, unsigned len, unsigned& resp, bool& land) {
  if (!injecting || resp != kOkay) return;
  if (bench.cycle < quiet_until[1][id] || bench.rng.below(1000) >= far_rate) return;
  quiet_until[1][id] = bench.cycle + 4000;
  resp = kSlverr;
  land = bench.rng.chance(50);
  far_failed.push_back(FailedBurst{id, addr, len, resp, land, bench.cycle});
  open_by_addr[1][addr].push_back(&far_failed.back());
  if (trace)
    tb_note("%llu write_resp: far SLVERR ID %#x at %#llx len %u, data %s", (unsigned long long)bench.cycle, id,
            (unsigned long long)addr, len, land ? "stored" : "dropped");
}

void WriteRespRun::write_done(unsigned port, uint64_t addr, unsigned resp) {
  if (resp == kOkay) return;
  auto found = open_by_addr[port].find(addr);
  TB_CHECK(found != open_by_addr[port].end() && !found->second.empty(), "%s B error at %#llx that was never injected",
           port ? "far" : "near", (unsigned long long)addr);
  FailedBurst* burst = found->second.front();
  found->second.erase(found->second.begin());
  burst->b_cycle = bench.cycle;
  if (port == 1) {
    for (uint64_t sector = addr / kSectorBytes; sector <= (addr + 32ULL * burst->len) / kSectorBytes; sector++)
      retired_sectors.emplace(sector, bench.cycle);
  } else if (frame_write(burst->id)) {
    retired_frames.emplace((addr - layout.frame_base) / 4096, bench.cycle);
  }
}

void WriteRespRun::attach() {
  bench.near.on_write_burst = [this](uint8_t id, uint64_t addr, unsigned len,
                                     const std::vector<std::vector<uint8_t>>& strobe, unsigned& resp, bool& land) {
    near_burst(id, addr, len, strobe, resp, land);
  };
  bench.far.on_write_burst = [this](uint8_t id, uint64_t addr, unsigned len, const std::vector<std::vector<uint8_t>>&,
                                    unsigned& resp, bool& land) { far_burst(id, addr, len, resp, land); };
  bench.near.on_write_done = [this](uint64_t addr, unsigned resp) { write_done(0, addr, resp); };
  bench.far.on_write_done = [this](uint64_t addr, unsigned resp) { write_done(1, addr, resp); };
  bench.near.on_ar = [this](uint8_t id, uint64_t addr, unsigned len) {
    if (unit_of(id) == kUnitHost || (unit_of(id) == kUnitMigrate && ((id >> 4) & 3) == 1))
      check_not_retired(0, id, addr, len, "read");
  };
  bench.near.on_aw = [this](uint8_t id, uint64_t addr, unsigned len) {
    if (unit_of(id) == kUnitHost) check_not_retired(0, id, addr, len, "write");
  };
  bench.far.on_ar = [this](uint8_t id, uint64_t addr, unsigned len) { check_not_retired(1, id, addr, len, "read"); };
  bench.far.on_aw = [this](uint8_t id, uint64_t addr, unsigned len) { check_not_retired(1, id, addr, len, "write"); };
}

void WriteRespRun::traffic_round(unsigned count) {
  TrafficOptions options;
  options.write_percent = 45;
  options.ids = 32;
  for (unsigned i = 0; i < count; i++) {
    uint64_t page = bench.rng.chance(30) ? host_pages[bench.rng.below(unsigned(host_pages.size()))]
                                         : pool[bench.rng.below(unsigned(pool.size()))];
    // Whole-page writes make a partly landed write visible line by line
    if (bench.rng.chance(15))
      txns.push_back(line_write(bench.rng, uint8_t(bench.rng.below(32)), page, 0, 64));
    else
      txns.push_back(random_txn(bench.rng, page, options));
    bench.host.push(txns.back());
  }
}

void WriteRespRun::pop_log() {
  for (auto& entry : bench.pop_log()) {
    if (trace)
      tb_note("%llu write_resp: log code %u source %u page %#llx syndrome %#x quarantined %d",
              (unsigned long long)bench.cycle, entry.code, entry.source, (unsigned long long)entry.page,
              entry.syndrome, entry.quarantined);
    log.push_back(entry);
  }
}

// A demand promotion whose first frame write fails, once for a read and once for a write
void WriteRespRun::failed_promotions() {
  std::vector<uint64_t> far_now;
  for (uint64_t page : pool)
    if (job_pages.count(page) && unpack_fields(secded_decode(bench.read_raw_entry(page)).corrected).state == kFar)
      far_now.push_back(page);
  TB_CHECK(far_now.size() >= 2, "only %zu FAR pages left for the failed promotions", far_now.size());

  for (unsigned i = 0; i < 2; i++) {
    uint64_t page = far_now[i];
    size_t failed_before = frame_failed.size();
    bool write = i == 1;
    auto txn = write ? line_write(bench.rng, 3, page, 0, 64) : line_read(3, page, 0, 64);
    arm_frame = true;
    txns.push_back(txn);
    bench.host.push(txn);
    bench.drain(400000);
    bench.run(3000);
    pop_log();
    TB_CHECK(!arm_frame && frame_failed.size() == failed_before + 1, "the promotion of page %#llx wrote no frame",
             (unsigned long long)page);
    arm_frame = false;

    uint32_t status = bench.command(MTC_OP_FLUSH);
    TB_CHECK(!(status & MTC_CMD_STATUS_ERROR), "FLUSH ended with an error (CMD_STATUS %#x)", status);
    EntryFields fields = unpack_fields(secded_decode(bench.read_raw_entry(page)).corrected);
    tb_note("write_resp: %s of FAR page %#llx whose promotion failed a frame write: %s, page %s afterwards",
            write ? "write" : "read", (unsigned long long)page,
            write ? (txn->bresp == kOkay ? "OKAY" : "SLVERR")
                  : (txn->poisoned_beats() ? "some beats poisoned" : "every beat with data"),
            state_name(fields.state));
    promotion_outcomes.push_back({page, txn, fields.state});
  }
}

// The page stays FAR, and a write waiting for the promotion answers SLVERR
void WriteRespRun::check_failed_promotions() {
  for (auto& outcome : promotion_outcomes) {
    TB_CHECK(outcome.state == kFar, "page %#llx is %s after a promotion that failed its frame write",
             (unsigned long long)outcome.page, state_name(outcome.state));
    if (outcome.txn->write)
      TB_CHECK(outcome.txn->bresp == kSlverr, "write to page %#llx answered %u after its promotion failed",
               (unsigned long long)outcome.page, outcome.txn->bresp);
  }
}

void WriteRespRun::touch_all() {
  for (uint64_t page : pool) {
    txns.push_back(line_read(uint8_t(page % 32), page, bench.rng.below(64), 1));
    bench.host.push(txns.back());
    if (bench.host.outstanding() > 16) bench.drain(400000);
  }
  bench.drain(400000);
}

// Every page read whole, so each line of a failed write is seen at least once
void WriteRespRun::read_back() {
  for (uint64_t page : pool) {
    txns.push_back(line_read(uint8_t(page % 32), page, 0, 64));
    bench.host.push(txns.back());
    if (bench.host.outstanding() > 16) bench.drain(400000);
  }
  bench.drain(400000);
}

void WriteRespRun::check_log(const std::vector<uint32_t>& counters) {
  std::map<unsigned, unsigned> by_code;
  std::map<uint64_t, unsigned> host_reports;
  unsigned migrate_near = 0, far_reports = 0, alloc_near = 0;
  std::vector<uint32_t> alloc_reports;
  for (auto& entry : log) {
    by_code[entry.code]++;
    if (foreign && foreign(entry)) continue;
    switch (entry.code) {
      case MTC_ERR_HOST_NEAR_SLVERR:
        TB_CHECK(entry.source == MTC_SRC_HOST && !entry.quarantined && host_page_set.count(entry.page),
                 "HOST_NEAR_SLVERR for page %#llx source %u quarantined %d", (unsigned long long)entry.page,
                 entry.source, entry.quarantined);
        host_reports[entry.page]++;
        break;
      case MTC_ERR_NEAR_SLVERR:
        if (entry.source == MTC_SRC_ALLOC) {
          TB_CHECK(entry.page == 0, "allocator NEAR_SLVERR with syndrome %#x names page %#llx", entry.syndrome,
                   (unsigned long long)entry.page);
          alloc_reports.push_back(entry.syndrome);
          alloc_near++;
        } else {
          TB_CHECK(entry.source == MTC_SRC_MIGRATE && (job_pages.count(entry.page) || zero_page_set.count(entry.page)),
                   "NEAR_SLVERR for page %#llx from source %u", (unsigned long long)entry.page, entry.source);
          TB_CHECK(!entry.quarantined || zero_page_set.count(entry.page),
                   "NEAR_SLVERR quarantined page %#llx, which never was a ZERO page", (unsigned long long)entry.page);
          migrate_near++;
        }
        break;
      case MTC_ERR_FAR_SLVERR:
        TB_CHECK(entry.source == MTC_SRC_MIGRATE && !entry.quarantined &&
                     (job_pages.count(entry.page) || zero_page_set.count(entry.page)),
                 "FAR_SLVERR for page %#llx source %u quarantined %d", (unsigned long long)entry.page, entry.source,
                 entry.quarantined);
        far_reports++;
        break;
      case MTC_ERR_RETIRED:
      case MTC_ERR_ALLOC_DOUBLE_FREE:
      case MTC_ERR_ALLOC_DOUBLE_USE:
      case MTC_ERR_ALLOC_RANGE: break;
      default:
        tb_fail("log entry with code %u for page %#llx source %u, which no write error explains", entry.code,
                (unsigned long long)entry.page, entry.source);
    }
  }

  // Ring writes give the class alone, bitmap writes the class and the slot. Syndrome 0 fits both the class 0
  // ring and slot 0 of the class 0 bitmap, so reports are paired with failed writes by a full matching, not first fit.
  auto fits = [&](uint32_t syndrome, const FailedBurst& burst) {
    unsigned cls;
    uint64_t first_slot;
    if (class_of_ring(burst.addr, cls)) return syndrome == (uint32_t(cls) << 29);
    if (class_of_bitmap(burst.addr, cls, first_slot))
      return (syndrome >> 29) == cls && (syndrome & 0x1fffffff) >= first_slot &&
             (syndrome & 0x1fffffff) < first_slot + 512;
    return false;
  };
  std::vector<int> paired(alloc_failed.size(), -1);
  std::function<bool(size_t, std::vector<bool>&)> pair_report = [&](size_t report, std::vector<bool>& seen) {
    for (size_t i = 0; i < alloc_failed.size(); i++) {
      if (seen[i] || !fits(alloc_reports[report], alloc_failed[i])) continue;
      seen[i] = true;
      if (paired[i] < 0 || pair_report(size_t(paired[i]), seen)) {
        paired[i] = int(report);
        return true;
      }
    }
    return false;
  };
  for (size_t report = 0; report < alloc_reports.size(); report++) {
    std::vector<bool> seen(alloc_failed.size(), false);
    TB_CHECK(pair_report(report, seen),
             "allocator NEAR_SLVERR with syndrome %#x matches no failed ring or bitmap write", alloc_reports[report]);
  }

  unsigned alloc_dropped = 0, ring_writes = 0, decerr = 0;
  for (auto& burst : alloc_failed) {
    unsigned cls;
    alloc_dropped += !burst.land;
    ring_writes += class_of_ring(burst.addr, cls);
  }
  for (auto* group : {&host_failed, &frame_failed, &alloc_failed})
    for (auto& burst : *group) decerr += burst.resp == kDecerr;
  unsigned alloc_faults = by_code[MTC_ERR_ALLOC_DOUBLE_FREE] + by_code[MTC_ERR_ALLOC_DOUBLE_USE] +
                          by_code[MTC_ERR_ALLOC_RANGE];
  unsigned host_failed_count = unsigned(host_failed.size());
  unsigned host_report_count = 0;
  for (auto& [page, reports] : host_reports) host_report_count += reports;
  tb_note("write_resp: failed writes injected: host %u, frame %zu, far %zu, allocator %zu (%u to rings, %u "
          "dropped, %u ring writes seen), write-back %zu, %u of them DECERR",
          host_failed_count, frame_failed.size(), far_failed.size(), alloc_failed.size(), ring_writes, alloc_dropped,
          ring_seen,
          writeback_failed.size(), decerr);
  tb_note("write_resp: reports: HOST_NEAR_SLVERR %u, migration NEAR_SLVERR %u, FAR_SLVERR %u, allocator "
          "NEAR_SLVERR %u, RETIRED %u, allocator faults %u, META_WB_SLVERR %u",
          host_report_count, migrate_near, far_reports, alloc_near, by_code[MTC_ERR_RETIRED], alloc_faults,
          by_code[MTC_ERR_META_WB_SLVERR]);

  TB_CHECK(by_code[MTC_ERR_META_WB_SLVERR] == 0, "%u META_WB_SLVERR reports, but no write-back failed four times",
           by_code[MTC_ERR_META_WB_SLVERR]);
  TB_CHECK(alloc_near == alloc_failed.size(), "%u allocator NEAR_SLVERR reports for %zu failed allocator writes",
           alloc_near, alloc_failed.size());
  TB_CHECK(alloc_faults <= alloc_dropped, "%u allocator faults for %u allocator writes that did not land",
           alloc_faults, alloc_dropped);
  if (!foreign)
    TB_CHECK(migrate_near <= frame_failed.size() && migrate_near + counters[MTC_CNT_PREEMPT] >= frame_failed.size(),
             "%u migration NEAR_SLVERR reports for %zu failed frame writes and %u preemptions", migrate_near,
             frame_failed.size(), counters[MTC_CNT_PREEMPT]);
  TB_CHECK(far_reports <= far_failed.size(), "%u FAR_SLVERR reports for %zu failed far writes", far_reports,
           far_failed.size());
  TB_CHECK(by_code[MTC_ERR_RETIRED] == frame_failed.size() + far_failed.size(),
           "%u RETIRED reports for %zu failed frame writes and %zu failed far writes", by_code[MTC_ERR_RETIRED],
           frame_failed.size(), far_failed.size());
  TB_CHECK(counters[MTC_CNT_JOB_TIMEOUT] == 0, "%u jobs passed the watchdog", counters[MTC_CNT_JOB_TIMEOUT]);

  struct Tally {
    unsigned counter;
    std::vector<unsigned> codes;
  } tallies[] = {
      {MTC_CNT_NEAR_SLVERR,
       {MTC_ERR_META_FILL_SLVERR, MTC_ERR_META_WB_SLVERR, MTC_ERR_NEAR_SLVERR, MTC_ERR_HOST_NEAR_SLVERR}},
      {MTC_CNT_FAR_SLVERR, {MTC_ERR_FAR_SLVERR}},
      {MTC_CNT_ALLOC_FAULT, {MTC_ERR_ALLOC_DOUBLE_FREE, MTC_ERR_ALLOC_DOUBLE_USE, MTC_ERR_ALLOC_RANGE}},
      {MTC_CNT_RETIRED, {MTC_ERR_RETIRED}},
  };
  for (auto& tally : tallies) {
    unsigned logged = 0;
    for (unsigned code : tally.codes) logged += by_code[code];
    TB_CHECK(counters[tally.counter] == logged, "counter %u is %u, but the log holds %u reports of its codes",
             tally.counter, counters[tally.counter], logged);
  }
  uint32_t overflow = bench.apb_read(MTC_LOG_OVERFLOW);
  TB_CHECK(overflow == 0, "%u reports were lost to a full log", overflow);
}

// Each failed host burst fails a write that covers it, and each failed write has such a burst. The
// specification does not say whether a write with two failed bursts reports once or twice, so we accept
// anything from one report per failed write to one per failed burst.
void WriteRespRun::check_host_pages() {
  std::map<uint64_t, unsigned> failed_writes, failed_bursts, reports;
  for (auto& entry : log)
    if (entry.code == MTC_ERR_HOST_NEAR_SLVERR) reports[entry.page]++;
  auto covers = [](const HostTxn& txn, const FailedBurst& burst) {
    unsigned first = unsigned((burst.addr >> 6) & 63);
    return txn.page() == burst.page && txn.accept_cycle < burst.last_beat_cycle && txn.done_cycle >= burst.b_cycle &&
           txn.first_line() <= first + burst.len && txn.last_line() >= first;
  };
  for (auto& burst : host_failed) {
    TB_CHECK(burst.b_cycle, "host burst at %#llx never got its B", (unsigned long long)burst.addr);
    bool answered = false;
    for (auto& txn : txns)
      if (txn->write && txn->done && txn->bresp == kSlverr && covers(*txn, burst)) answered = true;
    TB_CHECK(answered, "near %s on a host burst to page %#llx at %#llx (B at cycle %llu) failed no host write",
             burst.resp == kSlverr ? "SLVERR" : "DECERR", (unsigned long long)burst.page,
             (unsigned long long)burst.addr, (unsigned long long)burst.b_cycle);
    failed_bursts[burst.page]++;
  }
  for (auto& txn : txns) {
    if (!host_page_set.count(txn->page())) continue;
    if (!txn->write) {
      TB_CHECK(txn->poisoned_beats() == 0, "read of page %#llx poisoned with no fault on its reads",
               (unsigned long long)txn->page());
      continue;
    }
    if (txn->bresp == kOkay) continue;
    bool explained = false;
    for (auto& burst : host_failed) explained |= covers(*txn, burst);
    TB_CHECK(explained, "write to page %#llx at %#llx answered %u with no failed burst of its own",
             (unsigned long long)txn->page(), (unsigned long long)txn->addr, txn->bresp);
    failed_writes[txn->page()]++;
  }
  for (uint64_t page : host_pages)
    TB_CHECK(reports[page] >= failed_writes[page] && reports[page] <= failed_bursts[page],
             "page %#llx: %u HOST_NEAR_SLVERR reports for %u failed writes and %u failed bursts",
             (unsigned long long)page, reports[page], failed_writes[page], failed_bursts[page]);
}

// A job page shows an error to the host only after a failed frame write of its own was reported
void WriteRespRun::check_job_pages() {
  std::map<uint64_t, uint64_t> first_report;
  for (auto& entry : log)
    if (entry.code == MTC_ERR_NEAR_SLVERR && entry.source == MTC_SRC_MIGRATE) first_report.emplace(entry.page, 0);
  unsigned poisoned = 0, failed = 0, promotion_reads = 0;
  for (auto& txn : txns) {
    uint64_t page = txn->page();
    if (!job_pages.count(page) && !zero_page_set.count(page)) continue;
    bool error = txn->write ? txn->bresp != kOkay : txn->poisoned_beats() != 0;
    if (!error) continue;
    TB_CHECK(first_report.count(page), "%s of page %#llx at %#llx failed, but no job of that page reported an error",
             txn->write ? "write" : "read", (unsigned long long)page, (unsigned long long)txn->addr);
    poisoned += !txn->write;
    failed += txn->write;
    promotion_reads += !txn->write && job_pages.count(page);
  }
  tb_note("write_resp: %u reads and %u writes failed with their job, %u of the reads on pages that were never ZERO",
          poisoned, failed, promotion_reads);
}

// Quarantined pages are exactly the ZERO pages whose fill failed, and no page keeps a retired frame or sector
void WriteRespRun::check_table() {
  std::set<uint64_t> quarantining;
  for (auto& entry : log)
    if (entry.code == MTC_ERR_NEAR_SLVERR && entry.source == MTC_SRC_MIGRATE && entry.quarantined &&
        !(foreign && foreign(entry)))
      quarantining.insert(entry.page);
  unsigned quarantined = 0;
  for (uint64_t page : pool) {
    SecdedResult decoded = secded_decode(bench.read_raw_entry(page));
    TB_CHECK(decoded.kind == SecdedResult::kClean, "page %#llx entry has syndrome %#x", (unsigned long long)page,
             decoded.syndrome);
    EntryFields fields = unpack_fields(decoded.corrected);
    if (fields.state == kQuarantined) {
      quarantined++;
      TB_CHECK(quarantining.count(page) && fields.frame == 0 && fields.sector == 0 && !fields.incompressible,
               "page %#llx is QUARANTINED (frame %u sector %u) without a failed zero fill reported for it",
               (unsigned long long)page, fields.frame, fields.sector);
    } else {
      TB_CHECK(!quarantining.count(page), "page %#llx was reported quarantined but its entry reads %s",
               (unsigned long long)page, state_name(fields.state));
    }
    if (fields.state == kNear)
      TB_CHECK(!retired_frames.count(fields.frame), "page %#llx is NEAR in retired frame %u", (unsigned long long)page,
               fields.frame);
    if (fields.state == kFar)
      for (unsigned s = 0; s < fields.size_class; s++)
        TB_CHECK(!retired_sectors.count(uint64_t(fields.sector) + s), "page %#llx is FAR on retired sector %llu",
                 (unsigned long long)page, (unsigned long long)(fields.sector + s));
  }

  // Every request to a quarantined page after its failed write must fail as well
  for (uint64_t page : quarantining) {
    uint64_t failed_at = ~0ULL;
    for (auto& txn : txns)
      if (txn->page() == page && txn->write && txn->bresp == kSlverr) failed_at = std::min(failed_at, txn->done_cycle);
    TB_CHECK(failed_at != ~0ULL, "page %#llx was quarantined by a zero fill that failed no write",
             (unsigned long long)page);
    for (auto& txn : txns) {
      if (txn->page() != page || txn->accept_cycle <= failed_at) continue;
      bool failed = txn->write ? txn->bresp == kSlverr : txn->poisoned_beats() == txn->beats.size();
      TB_CHECK(failed, "%s of quarantined page %#llx accepted at cycle %llu, after its failed zero fill, succeeded",
               txn->write ? "write" : "read", (unsigned long long)page, (unsigned long long)txn->accept_cycle);
    }
  }
  tb_note("write_resp: %u pages QUARANTINED by failed zero fills, %zu frames and %zu sectors retired", quarantined,
          retired_frames.size(), retired_sectors.size());
}

// SLVERR and DECERR on write responses of both tiers under host traffic and the sweep
TOP_TEST(corrupt_write_resp) {
  const unsigned rounds = unsigned(bench.args.num("rounds", 16));
  Layout& layout = bench.model.layout;
  layout.page_count = 4352;
  layout.frame_count = 512;
  WriteRespRun run(bench);
  run.trace = bench.args.has("trace_corrupt");
  run.setup();
  run.attach();
  bench.start(true);
  sweep_demoting(bench, 500);
  run.injecting = true;

  for (unsigned round = 0; round < rounds; round++) {
    run.traffic_round(40);
    bench.drain(400000);
    run.pop_log();
    bench.run(bench.rng.below(3000));

    // A quiet spell lets the sweep demote, then a flush writes back what is dirty
    if (round % 4 == 3) {
      bench.run(15000);
      uint32_t status = bench.command(MTC_OP_FLUSH);
      TB_CHECK(!(status & MTC_CMD_STATUS_ERROR), "FLUSH under write-back errors ended with an error (CMD_STATUS %#x)",
               status);
    }
    run.pop_log();

    // A demotion storm and then a promotion of every FAR page free enough frames and slots to reach the rings
    if (round == rounds / 2) {
      bench.apb_write(MTC_HIGH_WATERMARK, layout.frame_count);
      bench.apb_write(MTC_LOW_WATERMARK, layout.frame_count);
      bench.run(120000);
      bench.enable(true, false);
      bench.run(20000);
      bench.audit();
      run.pop_log();
      sweep_demoting(bench, 500);
      bench.apb_write(MTC_HIGH_WATERMARK, layout.frame_count);
      bench.apb_write(MTC_LOW_WATERMARK, 0);
      run.touch_all();
      run.pop_log();
      sweep_demoting(bench, 500);
    }
  }

  // Quiesce, read everything back, then account for the run
  run.injecting = false;
  bench.enable(true, false);
  bench.run(20000);
  bench.drain(400000);
  bench.audit();
  run.read_back();
  uint32_t status = bench.command(MTC_OP_FLUSH);
  TB_CHECK(!(status & MTC_CMD_STATUS_ERROR), "FLUSH ended with an error (CMD_STATUS %#x)", status);
  run.pop_log();
  auto counters = bench.read_counters();
  run.check_log(counters);
  run.check_host_pages();
  run.check_job_pages();
  run.check_table();
  print_stats(bench, "corrupt_write_resp");
  tb_note("corrupt_write_resp: PROMOTION %u DEMOTION %u ZERO_PAGE %u INCOMPRESSIBLE %u ABORT %u SERVE %u PREEMPT %u",
          counters[MTC_CNT_PROMOTION], counters[MTC_CNT_DEMOTION], counters[MTC_CNT_ZERO_PAGE],
          counters[MTC_CNT_INCOMPRESSIBLE], counters[MTC_CNT_ABORT], counters[MTC_CNT_SERVE],
          counters[MTC_CNT_PREEMPT]);
  tb_note("corrupt_write_resp: %llu lines of failed host writes, %llu of them settled by a later read",
          (unsigned long long)bench.model.stats.uncertain, (unsigned long long)bench.model.stats.resolved);
  bench.audit();
}

// A demand promotion fails its first frame write, under a read and then under a write
TOP_TEST(write_resp_failed_promotion) {
  Layout& layout = bench.model.layout;
  layout.page_count = 4352;
  layout.frame_count = 512;
  WriteRespRun run(bench);
  run.trace = bench.args.has("trace_corrupt");
  run.setup();
  run.attach();
  bench.start(false);
  bench.enable(true, false);

  run.failed_promotions();
  auto counters = bench.read_counters();
  run.pop_log();
  unsigned near_reports = 0, retired = 0;
  for (auto& entry : run.log) {
    if (entry.code == MTC_ERR_NEAR_SLVERR)
      TB_CHECK(entry.source == MTC_SRC_MIGRATE && !entry.quarantined, "NEAR_SLVERR from source %u quarantined %d",
               entry.source, entry.quarantined);
    else
      TB_CHECK(entry.code == MTC_ERR_RETIRED, "log entry with code %u for page %#llx", entry.code,
               (unsigned long long)entry.page);
    near_reports += entry.code == MTC_ERR_NEAR_SLVERR;
    retired += entry.code == MTC_ERR_RETIRED;
  }
  tb_note("write_resp_failed_promotion: NEAR_SLVERR %u, RETIRED %u, PROMOTION %u", near_reports, retired,
          counters[MTC_CNT_PROMOTION]);
  TB_CHECK(near_reports == 2 && retired == 2, "%u NEAR_SLVERR and %u RETIRED reports for two failed frame writes",
           near_reports, retired);
  run.check_failed_promotions();
  run.check_table();
  bench.audit();
}
