#include <lz4.h>

#include <algorithm>
#include <deque>

#include "mtc_regs.h"
#include "races.h"

namespace {

constexpr unsigned kSourceMigrate = 3;

bool from_migrate(uint8_t id) { return (id >> 6) == kSourceMigrate; }

// ELF and Python pages alternately, every third one packed by the HC compressor
std::vector<PreloadedFar> preload_far_pages(Bench& bench, uint64_t first_page, unsigned count) {
  auto elf = compressible_of_class(PageClass::Elf, (count + 1) / 2);
  auto python = compressible_of_class(PageClass::Python, count / 2);
  std::vector<PreloadedFar> loaded;
  for (unsigned i = 0; i < count; i++)
    loaded.push_back(bench.preload_far(first_page + i, i % 2 ? python[i / 2] : elf[i / 2], i % 3 == 2));
  return loaded;
}

void wait_counter(Bench& bench, unsigned n, uint32_t value, uint64_t limit, const char* what) {
  uint64_t start = bench.cycle;
  while (read_counter(bench, n) < value) {
    TB_CHECK(bench.cycle - start < limit, "timeout after %llu cycles waiting for %s", (unsigned long long)limit, what);
    bench.run(50);
  }
}

// Near traffic of the migration engine to one frame
struct FrameWatch {
  uint64_t low = 0, high = 0;
  unsigned lines_read = 0;
  uint64_t first_read_beat = 0;
  void attach(Bench& bench, uint64_t frame) {
    low = bench.model.layout.frame_addr(frame);
    high = low + 4096;
    bench.near.on_first_r = [this, &bench](uint8_t id, uint64_t addr, uint64_t) {
      if (from_migrate(id) && addr >= low && addr < high && !first_read_beat) first_read_beat = bench.cycle;
    };
    bench.near.on_last_r = [this](uint8_t id, uint64_t addr, unsigned len) {
      if (from_migrate(id) && addr >= low && addr < high) lines_read += len + 1;
    };
  }
};

enum class DemoteKind { kCompressible, kZero, kIncompressible };

// A host write lands while a demotion holds the page, before its commit
void demote_race(Bench& bench, DemoteKind kind, const char* name) {
  bench.model.layout.page_count = 64;
  bench.model.layout.frame_count = 16;
  bench.clear_table();
  const uint64_t target = 5;
  std::shared_ptr<PageBytes> content = kind == DemoteKind::kCompressible ? compressible_of_class(PageClass::Elf, 1)[0]
                                       : kind == DemoteKind::kZero        ? std::make_shared<PageBytes>()
                                                                          : random_page(bench.rng);
  uint32_t frame = bench.preload_near(target, content);

  // The far B is held back, so the compressed page waits for it between compression and commit
  if (kind == DemoteKind::kCompressible) bench.far.config.latency_min = bench.far.config.latency_max = 1500;
  bench.start();
  bench.host.config.valid_percent = 100;
  FrameWatch watch;
  watch.attach(bench, frame);
  uint64_t far_aw = 0;
  bench.far.on_aw = [&](uint8_t, uint64_t, unsigned) {
    if (!far_aw) far_aw = bench.cycle;
  };
  set_policy(bench, 17, 17, target, 0x10000, 0x10000);
  bench.enable(true, true);

  // Compressible pages are hit at their far write, incompressible ones once the frame is read, and zero pages
  // while it is read, because the zero flag may be ready as soon as the last line is in
  auto triggered = [&] {
    if (kind == DemoteKind::kCompressible) return far_aw != 0;
    if (kind == DemoteKind::kIncompressible) return watch.lines_read >= kLinesPerPage;
    return watch.first_read_beat != 0;
  };
  bench.run_until(triggered, 20000, "the demotion to start");
  unsigned lines_at_trigger = watch.lines_read;
  uint64_t trigger = bench.cycle;
  auto write = line_write(bench.rng, 1, target, 10, 2);
  bench.host.push(write);
  bench.enable(true, false);
  bench.drain(50000);

  // Wait for the demotion to end one way or another
  uint64_t start = bench.cycle;
  for (;;) {
    uint32_t ended = read_counter(bench, MTC_CNT_ABORT) + read_counter(bench, MTC_CNT_DEMOTION) +
                     read_counter(bench, MTC_CNT_ZERO_PAGE) + read_counter(bench, MTC_CNT_INCOMPRESSIBLE);
    if (ended) break;
    TB_CHECK(bench.cycle - start < 20000, "%s: the demotion never ended", name);
    bench.run(50);
  }
  bench.run(3000);
  auto counters = bench.read_counters();
  tb_note("%s: trigger at %llu (frame read %u lines by then), write accepted at %llu and answered %u at %llu, "
          "ABORT %u DEMOTION %u ZERO_PAGE %u INCOMPRESSIBLE %u",
          name, (unsigned long long)trigger, lines_at_trigger, (unsigned long long)write->accept_cycle, write->bresp,
          (unsigned long long)write->done_cycle, counters[MTC_CNT_ABORT], counters[MTC_CNT_DEMOTION],
          counters[MTC_CNT_ZERO_PAGE], counters[MTC_CNT_INCOMPRESSIBLE]);
  TB_CHECK(write->bresp == kOkay, "the host write answered %u", write->bresp);
  TB_CHECK(counters[MTC_CNT_ABORT] == 1, "ABORT %u, expected 1", counters[MTC_CNT_ABORT]);
  TB_CHECK(counters[MTC_CNT_DEMOTION] + counters[MTC_CNT_ZERO_PAGE] + counters[MTC_CNT_INCOMPRESSIBLE] == 0,
           "the demotion committed after the host write");

  // The write is kept and the page keeps its frame
  auto read = line_read(2, target, 0, 64);
  bench.host.push(read);
  bench.drain();
  bench.audit();
  EntryFields fields = unpack_fields(bench.read_raw_entry(target));
  TB_CHECK(fields.state == kNear && fields.frame == frame, "page is %s with frame %u, expected NEAR with frame %u",
           state_name(fields.state), fields.frame, frame);
  TB_CHECK(!fields.incompressible, "incompressible set after the host write");
  print_stats(bench, name);
}

}  // namespace

TOP_TEST(demote_race_compressible) { demote_race(bench, DemoteKind::kCompressible, "demote_race_compressible"); }

TOP_TEST(demote_race_zero) { demote_race(bench, DemoteKind::kZero, "demote_race_zero"); }

TOP_TEST(demote_race_incompressible) {
  demote_race(bench, DemoteKind::kIncompressible, "demote_race_incompressible");
}

// Near SLVERR on one line of a demotion's frame read: the job fails and the page stays NEAR
TOP_TEST(demote_read_slverr) {
  bench.model.layout.page_count = 64;
  bench.model.layout.frame_count = 16;
  bench.clear_table();
  const uint64_t target = 9;
  uint32_t frame = bench.preload_near(target, compressible_of_class(PageClass::Python, 1)[0]);
  MemFault fault;
  fault.low = bench.model.layout.frame_addr(frame) + 64 * 20;
  fault.high = fault.low + 64;
  fault.count = 1;
  bench.near.faults.push_back(fault);
  bench.start();
  uint32_t free_before = bench.apb_read(MTC_FREE_FRAMES);
  set_policy(bench, 17, 17, target, 0x10000, 0x10000);
  bench.enable(true, true);
  bench.run_until([&] { return bench.near.faults[0].hits > 0; }, 20000, "the demotion to read the frame");
  bench.enable(true, false);
  wait_counter(bench, MTC_CNT_NEAR_SLVERR, 1, 20000, "the demotion to report its near SLVERR");
  bench.run(3000);

  auto counters = bench.read_counters();
  auto log = bench.pop_log();
  uint32_t free_after = bench.apb_read(MTC_FREE_FRAMES);
  bool logged = false;
  for (auto& entry : log) {
    tb_note("demote_read_slverr: log code %u source %u page %#llx quarantined %d", entry.code, entry.source,
            (unsigned long long)entry.page, entry.quarantined);
    logged |= entry.code == MTC_ERR_NEAR_SLVERR && entry.page == target && !entry.quarantined;
  }
  tb_note("demote_read_slverr: NEAR_SLVERR %u DEMOTION %u ZERO_PAGE %u, FREE_FRAMES %u before and %u after",
          counters[MTC_CNT_NEAR_SLVERR], counters[MTC_CNT_DEMOTION], counters[MTC_CNT_ZERO_PAGE], free_before,
          free_after);
  TB_CHECK(logged, "no NEAR_SLVERR log entry for page %#llx without quarantine", (unsigned long long)target);
  TB_CHECK(counters[MTC_CNT_DEMOTION] + counters[MTC_CNT_ZERO_PAGE] + counters[MTC_CNT_INCOMPRESSIBLE] == 0,
           "the failed demotion committed");
  TB_CHECK(free_after == free_before, "the page's frame was freed by the failed demotion");

  bench.host.push(line_read(1, target, 0, 64));
  bench.drain();
  bench.audit();
  EntryFields fields = unpack_fields(bench.read_raw_entry(target));
  TB_CHECK(fields.state == kNear && fields.frame == frame, "page is %s with frame %u, expected NEAR with frame %u",
           state_name(fields.state), fields.frame, frame);
  print_stats(bench, "demote_read_slverr");
}

// A demand far read while the sweep promotes: no background stream starts ahead of the demand job
TOP_TEST(far_read_background) {
  bench.model.layout.page_count = 256;
  bench.model.layout.frame_count = 256;
  bench.clear_table();
  preload_near_range(bench, 0, 4);
  const unsigned background_count = 36, demand_count = 4;
  auto background = preload_far_pages(bench, 100, background_count);
  for (auto& far : background) mark_referenced(bench, far.page);
  auto demand = preload_far_pages(bench, 200, demand_count + 1);
  bench.near.config.latency_min = bench.near.config.latency_max = 60;
  bench.far.config.latency_min = bench.far.config.latency_max = 60;
  bench.start();
  bench.host.config.valid_percent = 100;
  bench.host.config.rready_percent = 100;

  std::map<uint64_t, uint64_t> page_of_sector;
  std::map<uint64_t, uint64_t> first_far_ar;
  std::set<uint64_t> background_pages;
  for (auto& far : background) {
    page_of_sector[far.sector] = far.page;
    background_pages.insert(far.page);
  }
  for (auto& far : demand) page_of_sector[far.sector] = far.page;
  bench.far.on_ar = [&](uint8_t, uint64_t addr, unsigned) {
    if (addr % kSectorBytes) return;
    auto found = page_of_sector.find(addr / kSectorBytes);
    if (found != page_of_sector.end()) first_far_ar.emplace(found->second, bench.cycle);
  };
  auto background_started = [&] {
    unsigned started = 0;
    for (auto& [page, cycle] : first_far_ar) started += background_pages.count(page);
    return started;
  };

  // Unloaded figure first, on the spare demand page
  auto baseline = line_read(1, demand.back().page, 63, 1);
  bench.host.push(baseline);
  bench.drain();
  uint64_t baseline_latency = baseline->first_cycle - baseline->accept_cycle;

  set_policy(bench, 0, 0, 100, 0x10000, 0x10000);
  bench.enable(true, true);
  std::vector<uint64_t> latencies;
  for (unsigned i = 0; i < demand_count; i++) {
    unsigned wanted = background_started() + 2;
    bench.run_until([&] { return background_started() >= wanted; }, 20000, "background promotions to start");
    uint64_t page = demand[i].page;
    auto read = line_read(uint8_t(2 + i), page, 63, 1);
    bench.host.push(read);
    bench.drain();
    uint64_t latency = read->first_cycle - read->accept_cycle;
    latencies.push_back(latency);

    // Background streams that started after the demand job was surely waiting for a buffer
    unsigned overtaken = 0;
    uint64_t demand_ar = first_far_ar.at(page);
    for (auto& [other, cycle] : first_far_ar)
      if (background_pages.count(other) && cycle > read->accept_cycle + 300 && cycle < demand_ar) overtaken++;
    tb_note("far_read_background: demand read %u of page %#llx, AR to data %llu cycles, far AR %llu cycles after "
            "acceptance, %u background streams started in between, %u background streams started so far",
            i, (unsigned long long)page, (unsigned long long)latency,
            (unsigned long long)(demand_ar - read->accept_cycle), overtaken, background_started());
    TB_CHECK(overtaken == 0, "%u background streams started ahead of the waiting demand job", overtaken);
  }
  bench.enable(true, false);
  bench.run(8000);
  auto counters = bench.read_counters();
  uint64_t worst = *std::max_element(latencies.begin(), latencies.end());
  tb_note("far_read_background: demand far read of the last line: %llu cycles unloaded, worst %llu under background "
          "promotions; PROMOTION %u PREEMPT %u JOB_TIMEOUT %u",
          (unsigned long long)baseline_latency, (unsigned long long)worst, counters[MTC_CNT_PROMOTION],
          counters[MTC_CNT_PREEMPT], counters[MTC_CNT_JOB_TIMEOUT]);
  TB_CHECK(counters[MTC_CNT_JOB_TIMEOUT] == 0, "a job timed out");
  print_stats(bench, "far_read_background");
  bench.audit();
}

// Four demand jobs at once while the far model reorders and interleaves across IDs
TOP_TEST(far_four_jobs) {
  bench.clear_table();
  preload_near_range(bench, 0, 4);
  auto loaded = preload_far_pages(bench, 64, 16);
  bench.far.config.latency_min = 20;
  bench.far.config.latency_max = 300;
  bench.far.config.interleave_percent = 30;
  bench.start();
  bench.host.config.valid_percent = 100;

  std::map<uint8_t, std::deque<uint64_t>> waiting;
  std::set<uint8_t> ids;
  unsigned reordered = 0, most_waiting = 0;
  bench.far.on_ar = [&](uint8_t id, uint64_t, unsigned) {
    waiting[id].push_back(bench.cycle);
    ids.insert(id);
    unsigned busy = 0;
    for (auto& [other, queue] : waiting) busy += !queue.empty();
    most_waiting = std::max(most_waiting, busy);
  };
  bench.far.on_first_r = [&](uint8_t id, uint64_t, uint64_t) {
    TB_CHECK(!waiting[id].empty(), "far R on ID %u with no burst outstanding", id);
    uint64_t issued = waiting[id].front();
    waiting[id].pop_front();
    for (auto& [other, queue] : waiting)
      if (other != id && !queue.empty() && queue.front() < issued) reordered++;
  };

  // Quarter-page reads, so all four fit in the read data buffer at once
  for (unsigned round = 0; round < 4; round++) {
    for (unsigned i = 0; i < 4; i++) {
      auto& far = loaded[4 * round + i];
      bench.host.push(line_read(uint8_t(i), far.page, 48, 16));
    }
    bench.drain();
  }
  auto counters = bench.read_counters();
  tb_note("far_four_jobs: far IDs used %zu, at most %u IDs with reads waiting, %u bursts answered ahead of an older "
          "burst of another ID, PROMOTION %u JOB_TIMEOUT %u",
          ids.size(), most_waiting, reordered, counters[MTC_CNT_PROMOTION], counters[MTC_CNT_JOB_TIMEOUT]);
  TB_CHECK(ids.size() == 4, "only %zu far IDs used by four jobs at once", ids.size());
  TB_CHECK(reordered > 0, "the far model never reordered across IDs, so the scenario was not reached");
  TB_CHECK(counters[MTC_CNT_PROMOTION] == loaded.size() && counters[MTC_CNT_JOB_TIMEOUT] == 0,
           "PROMOTION %u for %zu pages", counters[MTC_CNT_PROMOTION], loaded.size());
  print_stats(bench, "far_four_jobs");
  bench.audit();
}

// Planned reset with live pages: flush, save, reset, restore, then every page reads back
TOP_TEST(save_restore_live) {
  bench.check_bitmap = true;
  bench.model.layout.page_count = 256;
  bench.model.layout.frame_count = 48;
  bench.clear_table();
  preload_near_range(bench, 0, 8);
  auto near_corpus = compressible_of_class(PageClass::Elf, 8);
  for (unsigned i = 0; i < 8; i++) bench.preload_near(8 + i, near_corpus[i]);
  auto loaded = preload_far_pages(bench, 64, 16);
  std::vector<uint64_t> zero_pages;
  for (uint64_t page = 128; page < 160; page++) {
    bench.preload_zero(page);
    zero_pages.push_back(page);
  }
  bench.start();

  // Before the reset: promotions, zero fills, releases and demotions move frames and slots around
  for (unsigned i = 0; i < 8; i++) bench.host.push(line_read(uint8_t(i), loaded[i].page, 0, 64));
  for (unsigned i = 0; i < 8; i++) bench.host.push(line_write(bench.rng, uint8_t(16 + i), zero_pages[i], i, 2));
  bench.drain();
  for (uint64_t page : {0, 1}) {
    TB_CHECK(!(bench.command(MTC_OP_RELEASE, page) & MTC_CMD_STATUS_ERROR), "RELEASE failed");
    bench.model.release(page, bench.cycle);
  }
  set_policy(bench, 48, 49, 8, 0x10000, 0x10000);
  bench.enable(true, true);
  bench.run(12000);
  bench.enable(true, false);
  bench.run(8000);
  auto before = bench.read_counters();
  uint32_t free_before = bench.apb_read(MTC_FREE_FRAMES);

  // Planned reset: flush, disable, save
  uint32_t status = bench.command(MTC_OP_FLUSH);
  TB_CHECK(!(status & MTC_CMD_STATUS_ERROR), "FLUSH ended with an error (CMD_STATUS %#x)", status);
  bench.enable(false);
  bench.run(2000);
  status = bench.command(MTC_OP_SAVE);
  TB_CHECK(!(status & MTC_CMD_STATUS_ERROR), "SAVE ended with an error (CMD_STATUS %#x)", status);
  tb_note("save_restore_live: SAVE done at %llu with %u near and %u far transactions outstanding",
          (unsigned long long)bench.cycle, bench.near.outstanding(), bench.far.outstanding());
  bench.reset();
  bench.run(2);
  bench.program_layout();
  status = bench.command(MTC_OP_RESTORE);
  TB_CHECK(!(status & MTC_CMD_STATUS_ERROR), "RESTORE ended with an error (CMD_STATUS %#x)", status);
  bench.enable(true);
  bench.run(100);
  uint32_t free_after = bench.apb_read(MTC_FREE_FRAMES);
  tb_note("save_restore_live: before the reset DEMOTION %u ZERO_PAGE %u PROMOTION %u, FREE_FRAMES %u before and %u "
          "after",
          before[MTC_CNT_DEMOTION], before[MTC_CNT_ZERO_PAGE], before[MTC_CNT_PROMOTION], free_before, free_after);
  TB_CHECK(free_after == free_before, "FREE_FRAMES %u after the restore, %u before the save", free_after, free_before);

  // Every page reads back
  std::vector<uint64_t> all_pages;
  for (uint64_t page = 0; page < 16; page++) all_pages.push_back(page);
  for (auto& far : loaded) all_pages.push_back(far.page);
  for (uint64_t page : zero_pages) all_pages.push_back(page);
  for (uint64_t page : all_pages) bench.host.push(line_read(uint8_t(page), page, 0, 64));
  bench.drain(400000);

  // Zero fills and demotions again, so restored rings and bump pointers hand out frames and slots
  for (unsigned i = 8; i < 14; i++) bench.host.push(line_write(bench.rng, uint8_t(i), zero_pages[i], 3, 1));
  for (unsigned i = 8; i < loaded.size(); i++)
    bench.host.push(line_write(bench.rng, uint8_t(40 + i), loaded[i].page, 5, 1));
  bench.drain(400000);
  set_policy(bench, 48, 49, 0, 0x10000, 0x10000);
  bench.enable(true, true);
  bench.run(20000);
  bench.enable(true, false);
  bench.run(8000);
  for (uint64_t page : all_pages) bench.host.push(line_read(uint8_t(page), page, 0, 64));
  bench.drain(400000);

  auto counters = bench.read_counters();
  auto log = bench.pop_log();
  unsigned alloc_faults = 0;
  for (auto& entry : log) {
    tb_note("save_restore_live: log code %u source %u page %#llx syndrome %#x", entry.code, entry.source,
            (unsigned long long)entry.page, entry.syndrome);
    alloc_faults += entry.code == MTC_ERR_ALLOC_DOUBLE_FREE || entry.code == MTC_ERR_ALLOC_DOUBLE_USE ||
                    entry.code == MTC_ERR_ALLOC_RANGE;
  }
  tb_note("save_restore_live: after the restore DEMOTION %u ZERO_PAGE %u PROMOTION %u CAPACITY %u, FREE_FRAMES %u",
          counters[MTC_CNT_DEMOTION], counters[MTC_CNT_ZERO_PAGE], counters[MTC_CNT_PROMOTION],
          counters[MTC_CNT_CAPACITY], bench.apb_read(MTC_FREE_FRAMES));
  TB_CHECK(alloc_faults == 0 && counters[MTC_CNT_ALLOC_FAULT] == 0, "the restored allocator reported %u faults",
           alloc_faults);
  TB_CHECK(counters[MTC_CNT_DEMOTION] > 0, "no demotion after the restore, so no far slot was handed out");
  print_stats(bench, "save_restore_live");
  bench.audit();
}

// Every frame holds a NEAR page: FAR reads are served, and a write to a FAR page waits for a demotion
TOP_TEST(full_near_far_reads) {
  bench.model.layout.page_count = 1024;
  bench.model.layout.frame_count = 32;
  bench.clear_table();
  auto near_corpus = compressible_of_class(PageClass::Python, 32);
  for (unsigned i = 0; i < 32; i++) bench.preload_near(i, near_corpus[i]);
  auto loaded = preload_far_pages(bench, 512, 24);
  bench.start();
  TB_CHECK(bench.apb_read(MTC_FREE_FRAMES) == 0, "FREE_FRAMES %u with every frame preloaded",
           bench.apb_read(MTC_FREE_FRAMES));
  for (unsigned i = 0; i < 16; i++) bench.host.push(line_read(uint8_t(i), loaded[i].page, 0, 64));
  bench.drain();
  bench.run(500);
  uint32_t served = read_counter(bench, MTC_CNT_SERVE);

  // The write waits for a frame, and the sweep frees some
  const uint64_t write_page = loaded[16].page;
  auto write = line_write(bench.rng, 30, write_page, 12, 3);
  bench.host.push(write);
  for (unsigned i = 0; i < 16; i++) bench.host.push(line_read(uint8_t(i), loaded[i].page, bench.rng.below(60), 4));
  bench.run(2000);
  TB_CHECK(!write->done, "the write to a FAR page completed with no free frame");
  uint64_t migration_on = bench.cycle;
  set_policy(bench, 4, 33, 0, 0x10000, 0x10000);
  bench.enable(true, true);
  for (unsigned i = 17; i < loaded.size(); i++) bench.host.push(line_read(uint8_t(i), loaded[i].page, 0, 64));
  bench.drain(200000);
  bench.enable(true, false);
  bench.run(8000);
  auto counters = bench.read_counters();
  tb_note("full_near_far_reads: %u reads served before migration, write answered %u %llu cycles after migration was "
          "enabled; SERVE %u PROMOTION %u DEMOTION %u ZERO_PAGE %u CAPACITY %u",
          served, write->bresp, (unsigned long long)(write->done_cycle - migration_on), counters[MTC_CNT_SERVE],
          counters[MTC_CNT_PROMOTION], counters[MTC_CNT_DEMOTION], counters[MTC_CNT_ZERO_PAGE],
          counters[MTC_CNT_CAPACITY]);
  TB_CHECK(served == 16, "SERVE %u after 16 reads with no free frame", served);
  TB_CHECK(write->bresp == kOkay, "the write to a FAR page answered %u", write->bresp);
  TB_CHECK(counters[MTC_CNT_DEMOTION] > 0 && counters[MTC_CNT_CAPACITY] == 0, "no demotion freed a frame");
  print_stats(bench, "full_near_far_reads");
  bench.audit();
}

// Four pages of one set held by far jobs pin every way, so later lookups in the set wait for an unlock
TOP_TEST(set_four_locked) {
  bench.clear_table();
  preload_near_range(bench, 0, 4);
  const uint64_t set = 7;
  std::vector<PreloadedFar> locked;
  auto contents = compressible_of_class(PageClass::Elf, 5);
  for (unsigned way = 0; way < 4; way++) locked.push_back(bench.preload_far(set + 1024 * way, contents[way]));
  const uint64_t near_page = set + 4096, far_page = set + 5120;
  bench.preload_near(near_page, random_page(bench.rng));
  bench.preload_far(far_page, contents[4]);
  bench.far.config.latency_min = bench.far.config.latency_max = 1500;
  bench.start();

  // Wake-ups must do the work, the backstop is set out of reach
  bench.apb_write(MTC_RETRY_BACKSTOP, 0xffff);
  bench.host.config.valid_percent = 100;
  std::vector<HostTxnPtr> far_reads;
  for (auto& far : locked) {
    far_reads.push_back(line_read(uint8_t(far.page), far.page, 0, 1));
    bench.host.push(far_reads.back());
  }
  bench.run(400);
  auto near_read = line_read(40, near_page, 0, 8);
  auto near_write = line_write(bench.rng, 41, near_page, 2, 1);
  auto far_read = line_read(42, far_page, 0, 64);
  bench.host.push(near_read);
  bench.host.push(near_write);
  bench.host.push(far_read);
  bench.drain(100000);
  uint64_t first_unlock = ~0ULL, last_unlock = 0;
  for (auto& txn : far_reads) {
    first_unlock = std::min(first_unlock, txn->done_cycle);
    last_unlock = std::max(last_unlock, txn->done_cycle);
  }
  uint64_t last = std::max({near_read->done_cycle, near_write->done_cycle, far_read->done_cycle});
  tb_note("set_four_locked: first far read done at %llu, NEAR read at %llu, NEAR write at %llu, fifth FAR read at %llu",
          (unsigned long long)first_unlock, (unsigned long long)near_read->done_cycle,
          (unsigned long long)near_write->done_cycle, (unsigned long long)far_read->done_cycle);
  TB_CHECK(near_write->bresp == kOkay, "write in the pinned set answered %u", near_write->bresp);
  TB_CHECK(near_read->done_cycle < first_unlock + 2000 && last < last_unlock + 5000,
           "requests in the pinned set waited past their wake-up (NEAR read %llu cycles after the first unlock, "
           "last request %llu cycles after the last)",
           (unsigned long long)(near_read->done_cycle - first_unlock), (unsigned long long)(last - last_unlock));
  print_stats(bench, "set_four_locked");
  bench.audit();
}

// A promotion times out with a frame write still unanswered: the frame is not reused before that B
TOP_TEST(watchdog_frame_write) {
  bench.clear_table();
  preload_near_range(bench, 0, 4);
  auto loaded = preload_far_pages(bench, 64, 2);
  const uint64_t zero_first = 200, zero_second = 201;
  bench.preload_zero(zero_first);
  bench.preload_zero(zero_second);
  bench.model.layout.frame_count = bench.frames_used + 2;
  const Layout& l = bench.model.layout;
  const uint32_t frame = bench.frames_used;
  const uint64_t low = l.frame_addr(frame), high = low + 4096;
  const unsigned delay = 8000;
  MemFault slow;
  slow.kind = MemFault::kDelay;
  slow.on_read = false;
  slow.on_write = true;
  slow.low = low;
  slow.high = high;
  slow.count = 1;
  slow.delay = delay;
  bench.near.faults.push_back(slow);
  bench.start();
  bench.apb_write(MTC_JOB_TIMEOUT, 1500);
  bench.apb_write(MTC_WRITE_WAIT_TIMEOUT, delay + 4000);

  // Writes to the frame in flight, and any other access to it while they are
  unsigned writes_out = 0, early_access = 0;
  bool timed_out = false;
  uint64_t last_b = 0, first_reuse = 0;
  bench.near.on_aw = [&](uint8_t, uint64_t addr, unsigned) {
    if (addr < low || addr >= high) return;
    if (timed_out && writes_out) early_access++;
    if (timed_out && !first_reuse) first_reuse = bench.cycle;
    writes_out++;
  };
  bench.near.on_ar = [&](uint8_t, uint64_t addr, unsigned) {
    if (addr < low || addr >= high) return;
    if (timed_out && writes_out) early_access++;
    if (timed_out && !first_reuse) first_reuse = bench.cycle;
  };
  bench.near.on_write_done = [&](uint64_t addr, unsigned) {
    if (addr < low || addr >= high) return;
    writes_out--;
    last_b = bench.cycle;
  };

  for (uint64_t page : {loaded[0].page, zero_first, zero_second}) {
    auto& info = bench.model.page(page);
    info.may_error = true;
    info.quarantine_on_error = false;
  }
  auto read = line_read(1, loaded[0].page, 0, 64);
  bench.host.push(read);
  uint64_t start = bench.cycle;
  while (!read_counter(bench, MTC_CNT_JOB_TIMEOUT)) {
    TB_CHECK(bench.cycle - start < 20000, "the promotion never timed out");
    bench.run(20);
  }
  timed_out = true;
  uint64_t timeout_seen = bench.cycle;
  unsigned out_at_timeout = writes_out;
  TB_CHECK(out_at_timeout > 0, "no write to frame %u was outstanding when the job timed out", frame);

  // Two zero fills want frames, and only one is free until the held write answers
  auto first_write = line_write(bench.rng, 2, zero_first, 0, 1);
  auto second_write = line_write(bench.rng, 3, zero_second, 0, 1);
  bench.host.push(first_write);
  bench.host.push(second_write);
  bench.drain(100000);
  bench.run(2000);
  auto counters = bench.read_counters();
  auto log = bench.pop_log();
  bool logged = false;
  for (auto& entry : log) {
    tb_note("watchdog_frame_write: log code %u source %u page %#llx", entry.code, entry.source,
            (unsigned long long)entry.page);
    logged |= entry.code == MTC_ERR_JOB_TIMEOUT;
  }
  tb_note("watchdog_frame_write: timeout seen at %llu with %u write bursts to frame %u outstanding, their last B at "
          "%llu, next access to the frame at %llu, zero fills answered %u and %u, JOB_TIMEOUT %u RETIRED %u "
          "CAPACITY %u",
          (unsigned long long)timeout_seen, out_at_timeout, frame, (unsigned long long)last_b,
          (unsigned long long)first_reuse, first_write->bresp, second_write->bresp, counters[MTC_CNT_JOB_TIMEOUT],
          counters[MTC_CNT_RETIRED], counters[MTC_CNT_CAPACITY]);
  TB_CHECK(logged && counters[MTC_CNT_JOB_TIMEOUT] == 1, "the timeout was not logged once");
  TB_CHECK(early_access == 0, "frame %u was used again %u times before its outstanding write answered", frame,
           early_access);
  TB_CHECK(writes_out == 0, "a write to frame %u never answered", frame);

  // The page kept its state, so a second read promotes it
  for (uint64_t page : {loaded[0].page, zero_first, zero_second}) bench.model.page(page).may_error = false;
  bench.host.push(line_read(4, loaded[0].page, 0, 64));
  bench.drain(100000);
  print_stats(bench, "watchdog_frame_write");
  bench.audit();
}

// RELEASE of a NEAR page while a host write to its frame waits for its B: the frame comes back only after that B
TOP_TEST(release_held_write) {
  bench.clear_table();
  preload_near_range(bench, 0, 4);
  const uint64_t target = 2, zero_page = 100;
  bench.preload_zero(zero_page);
  bench.model.layout.frame_count = bench.frames_used;
  const uint32_t frame = unpack_fields(bench.read_raw_entry(target)).frame;
  const uint64_t low = bench.model.layout.frame_addr(frame), high = low + 4096;
  MemFault slow;
  slow.kind = MemFault::kDelay;
  slow.on_read = false;
  slow.on_write = true;
  slow.low = low;
  slow.high = high;
  slow.count = 1;
  slow.delay = 4000;
  bench.near.faults.push_back(slow);
  bench.start();

  uint64_t held_b = 0, early_access = 0;
  bool released = false;
  auto touch = [&](uint8_t, uint64_t addr, unsigned) {
    if (addr >= low && addr < high && released && !held_b) early_access++;
  };
  bench.near.on_aw = touch;
  bench.near.on_ar = touch;
  bench.near.on_write_done = [&](uint64_t addr, unsigned) {
    if (addr >= low && addr < high && !held_b) held_b = bench.cycle;
  };

  auto write = line_write(bench.rng, 1, target, 6, 1);
  bench.host.push(write);
  bench.run_until([&] { return bench.near.faults[0].hits > 0; }, 5000, "the host write to reach the frame");
  TB_CHECK(bench.apb_read(MTC_FREE_FRAMES) == 0, "a frame is free before the release");
  TB_CHECK(!(bench.command(MTC_OP_RELEASE, target) & MTC_CMD_STATUS_ERROR), "RELEASE failed");
  bench.model.release(target, bench.cycle);
  released = true;
  uint64_t release_done = bench.cycle;

  // The frame count must stay at zero until the held B, then the frame returns
  uint64_t frame_back = 0;
  while (!frame_back) {
    TB_CHECK(bench.cycle - release_done < 20000, "the released frame never came back");
    if (bench.apb_read(MTC_FREE_FRAMES)) frame_back = bench.cycle;
    bench.run(20);
  }

  // A zero fill then takes the frame
  bench.host.push(line_write(bench.rng, 2, zero_page, 0, 1));
  bench.host.push(line_read(3, target, 0, 64));
  bench.drain();
  tb_note("release_held_write: write accepted at %llu, RELEASE done at %llu, held B at %llu, frame free again at %llu, "
          "%llu accesses to the frame between the release and the B",
          (unsigned long long)write->accept_cycle, (unsigned long long)release_done, (unsigned long long)held_b,
          (unsigned long long)frame_back, (unsigned long long)early_access);
  TB_CHECK(held_b && frame_back > held_b, "the frame was free again at %llu, before the held write's B at %llu",
           (unsigned long long)frame_back, (unsigned long long)held_b);
  TB_CHECK(early_access == 0, "the frame was used %llu times before the held write's B",
           (unsigned long long)early_access);
  print_stats(bench, "release_held_write");
  bench.audit();
}

// Every frame holds a NEAR page and the host keeps +reads one-line reads of FAR pages outstanding while the sweep
// demotes. A write to another FAR page must get one of the frames the demotions free, rather than lose each of them
// to a read promotion and answer SLVERR with CAPACITY.
TOP_TEST(full_near_write_during_reads) {
  const unsigned frames = 16, far_count = 48, jobs = 4;
  const unsigned outstanding = unsigned(bench.args.num("reads", 24));
  const uint64_t write_delay = bench.args.num("write_delay", 4000);
  bench.model.layout.page_count = bench.args.num("page_count", 128);
  bench.model.layout.frame_count = frames;
  bench.clear_table();
  auto near_corpus = compressible_of_class(PageClass::Python, frames);
  for (unsigned i = 0; i < frames; i++) bench.preload_near(i, near_corpus[i]);
  auto loaded = preload_far_pages(bench, bench.args.num("far_first", 32), far_count + 1);
  fixed_latency(bench.near, 30);
  fixed_latency(bench.far, 30);
  bench.start();
  TB_CHECK(bench.apb_read(MTC_FREE_FRAMES) == 0, "FREE_FRAMES %u with every frame preloaded",
           bench.apb_read(MTC_FREE_FRAMES));
  full_speed_host(bench);
  bench.apb_write(MTC_LOW_WATERMARK, 2);
  bench.apb_write(MTC_HIGH_WATERMARK, 0x3ffffff);
  bench.apb_write(MTC_SWEEP_INTERVAL, 1);
  bench.apb_write(MTC_BW_BYTES, 0x100000);
  bench.apb_write(MTC_BW_BURST, 0x100000);
  bench.enable(true, true);
  const uint32_t wait_limit = bench.apb_read(MTC_WRITE_WAIT_TIMEOUT);

  // Reads of random FAR pages, topped up every few cycles
  std::vector<HostTxnPtr> reads;
  unsigned issued = 0;
  auto top_up = [&]() {
    unsigned open = 0;
    for (auto& read : reads) open += !read->done;
    reads.erase(std::remove_if(reads.begin(), reads.end(), [](const HostTxnPtr& read) { return read->done; }),
                reads.end());
    for (; open < outstanding; open++, issued++) {
      uint64_t page = loaded[bench.rng.below(far_count)].page;
      reads.push_back(line_read(uint8_t(issued % 32), page, bench.rng.below(64), 1));
      bench.host.push(reads.back());
    }
  };
  const uint64_t began = bench.cycle;
  while (bench.cycle - began < write_delay) {
    top_up();
    bench.run(4);
  }
  const uint32_t promotions_before = read_counter(bench, MTC_CNT_PROMOTION);
  const uint32_t serves_before = read_counter(bench, MTC_CNT_SERVE);
  tb_note("full_near_write_during_reads: before the write PROMOTION %u SERVE %u DEMOTION %u", promotions_before,
          serves_before, read_counter(bench, MTC_CNT_DEMOTION));

  const uint64_t write_page = loaded[far_count].page;
  auto write = line_write(bench.rng, 40, write_page, 21, 1);
  bench.host.push(write);
  const uint64_t pushed = bench.cycle;
  bench.watchdog_cycles = 4 * uint64_t(wait_limit);
  while (!write->done && bench.cycle - pushed < 2 * uint64_t(wait_limit)) {
    top_up();
    bench.run(4);
  }
  const uint64_t waited = (write->done ? write->done_cycle : bench.cycle) - pushed;
  const uint32_t promoted = read_counter(bench, MTC_CNT_PROMOTION) - promotions_before;
  const uint32_t served = read_counter(bench, MTC_CNT_SERVE) - serves_before;
  const uint32_t free_at_answer = bench.apb_read(MTC_FREE_FRAMES);
  const unsigned issued_with_write = issued;
  bench.drain(400000);
  bench.enable(true, false);
  bench.run(8000);
  auto counters = bench.read_counters();
  tb_note("full_near_write_during_reads: %u reads issued, write %s after %llu cycles (wait limit %u); while it "
          "waited PROMOTION %u SERVE %u, FREE_FRAMES %u at its answer; in all PROMOTION %u SERVE %u DEMOTION %u "
          "CAPACITY %u",
          issued_with_write, write->done ? (write->bresp == kOkay ? "OKAY" : "SLVERR") : "not answered",
          (unsigned long long)waited, wait_limit, promoted, served, free_at_answer, counters[MTC_CNT_PROMOTION],
          counters[MTC_CNT_SERVE], counters[MTC_CNT_DEMOTION], counters[MTC_CNT_CAPACITY]);
  TB_CHECK(write->done, "the write to a FAR page has no B %llu cycles after it was issued", (unsigned long long)waited);
  TB_CHECK(write->bresp == kOkay && counters[MTC_CNT_CAPACITY] == 0,
           "the write to a FAR page answered %u with CAPACITY counted %u, while demotions freed frames",
           write->bresp, counters[MTC_CNT_CAPACITY]);
  TB_CHECK(counters[MTC_CNT_DEMOTION] > 0, "no demotion freed a frame");

  // Once the write waits, reads are served and only the promotions already holding a frame, at most one per job,
  // and the write's own can commit
  TB_CHECK(promoted <= jobs + 1, "%u promotions committed while the write waited for a frame", promoted);
  print_stats(bench, "full_near_write_during_reads");
  bench.audit();
}
