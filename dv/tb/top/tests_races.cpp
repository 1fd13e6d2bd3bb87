#include <lz4.h>

#include <algorithm>
#include <set>

#include "mtc_regs.h"
#include "races.h"

namespace {

constexpr unsigned kSmallHead = 250;   // about 270 stored bytes, class 1
constexpr unsigned kMediumHead = 700;  // about 720 stored bytes, class 2

unsigned free_frames(Bench& bench) { return bench.apb_read(MTC_FREE_FRAMES) & MTC_FREE_FRAMES_MASK; }

void expect_free_frames(Bench& bench, const TableView& table, const char* name) {
  unsigned expected = unsigned(bench.model.layout.frame_count - table.slot_owner[0].size());
  unsigned seen = free_frames(bench);
  TB_CHECK(seen == expected, "%s: FREE_FRAMES %u, but %llu frames less %zu held by pages leaves %u", name, seen,
           (unsigned long long)bench.model.layout.frame_count, table.slot_owner[0].size(), expected);
}

// Every page read back between two audits, then the free frame count and the allocator after SAVE
void read_back_and_audit(Bench& bench, const std::vector<uint64_t>& pages, const char* name) {
  bench.audit();
  for (uint64_t page : pages) bench.host.push(line_read(uint8_t(page), page, 0, 64));
  bench.drain(200000);
  bench.audit();
  expect_free_frames(bench, read_table(bench), name);
  save_and_audit(bench, name);
}

}  // namespace

// Far regions of two classes too small for the pages the sweep wants to demote
TOP_TEST(empty_ring_storm) {
  Layout& l = bench.model.layout;
  l.page_count = 128;
  l.frame_count = 40;
  for (unsigned c = 1; c < 8; c++) l.class_slot_count[c] = 2;
  l.class_slot_count[1] = 3;
  l.class_slot_count[2] = 4;
  bench.clear_table();

  std::vector<uint64_t> crafted, incompressible, zero, all;
  for (uint64_t page = 0; page < 22; page++) {
    unsigned head = page < 10 ? kSmallHead : kMediumHead;
    auto content = headed_page(bench.rng, head);
    int length = lz4_length(*content);
    TB_CHECK(page < 10 ? length <= 400 : (length > 600 && length <= 900), "page %llu packs to %d bytes",
             (unsigned long long)page, length);
    bench.preload_near(page, content);
    crafted.push_back(page);
  }
  for (uint64_t page = 22; page < 26; page++) {
    bench.preload_near(page, random_page(bench.rng));
    incompressible.push_back(page);
  }
  for (uint64_t page = 26; page < 30; page++) {
    bench.preload_near(page, std::make_shared<PageBytes>());
    zero.push_back(page);
  }
  for (uint64_t page = 0; page < 30; page++) all.push_back(page);
  bench.start();
  set_policy(bench, 41, 41, 0, 0x100000, 0x100000);
  bench.enable(true, true);

  // Storm under host traffic; writes stay inside the random head, so every page keeps its class
  uint64_t end = bench.cycle + bench.args.num("storm_cycles", 30000);
  while (bench.cycle < end) {
    if (bench.rng.chance(60)) {
      uint64_t page = all[bench.rng.below(unsigned(all.size()))];
      unsigned lines = bench.rng.range(1, 8);
      bench.host.push(line_read(uint8_t(bench.rng.below(16)), page, bench.rng.below(64 - lines + 1), lines));
    } else {
      uint64_t page = crafted[bench.rng.below(unsigned(crafted.size()))];
      unsigned head_lines = (page < 10 ? kSmallHead : kMediumHead) / 64;
      bench.host.push(line_write(bench.rng, uint8_t(16 + bench.rng.below(16)), page, bench.rng.below(head_lines), 1));
    }
    bench.run(bench.rng.range(20, 200));
  }
  bench.drain(200000);
  quiesce(bench);

  // Without host traffic every frame the engine reads is one demotion, and each ends in exactly one counter
  auto outcomes = [&] {
    return read_counter(bench, MTC_CNT_DEMOTION) + read_counter(bench, MTC_CNT_ZERO_PAGE) +
           read_counter(bench, MTC_CNT_INCOMPRESSIBLE) + read_counter(bench, MTC_CNT_EMPTY_RING) +
           read_counter(bench, MTC_CNT_ABORT);
  };
  uint64_t frame_bytes = 0;
  bench.near.on_ar = [&](uint8_t id, uint64_t addr, unsigned len) {
    if ((id >> 6) == 3 && addr >= l.frame_base && addr < l.frame_addr(l.frame_count)) frame_bytes += 64 * (len + 1);
  };
  uint32_t empty_before_quiet = read_counter(bench, MTC_CNT_EMPTY_RING);
  uint32_t outcomes_before_quiet = outcomes();
  bench.enable(true, true);
  bench.run(bench.args.num("quiet_cycles", 30000));
  quiesce(bench);
  bench.near.on_ar = nullptr;
  uint32_t empty_after_quiet = read_counter(bench, MTC_CNT_EMPTY_RING);
  uint32_t quiet_outcomes = outcomes() - outcomes_before_quiet;
  uint32_t demotions_dry = read_counter(bench, MTC_CNT_DEMOTION);
  TableView dry = flushed_table(bench);

  unsigned crafted_near = 0, crafted_marked = 0;
  for (uint64_t page : crafted) {
    auto& f = dry.entries.at(page);
    crafted_near += f.state == kNear;
    crafted_marked += f.state == kNear && f.incompressible;
  }
  unsigned other_states[4] = {};
  for (uint64_t page : incompressible) other_states[dry.entries.at(page).state]++;
  for (uint64_t page : zero) other_states[dry.entries.at(page).state]++;
  tb_note("empty_ring_storm: rings dry: FAR by class 1..7 = %u %u %u %u %u %u %u, %u crafted pages still NEAR, "
          "EMPTY_RING %u (%u in the quiet phase), DEMOTION %u ABORT %u, %u frames read and %u outcomes in the quiet "
          "phase, random and zero pages: %u NEAR (%u marked), %u ZERO",
          dry.far_by_class[1], dry.far_by_class[2], dry.far_by_class[3], dry.far_by_class[4], dry.far_by_class[5],
          dry.far_by_class[6], dry.far_by_class[7], crafted_near, empty_after_quiet,
          empty_after_quiet - empty_before_quiet, demotions_dry, read_counter(bench, MTC_CNT_ABORT),
          unsigned(frame_bytes / 4096), quiet_outcomes, other_states[kNear], dry.incompressible - crafted_marked,
          other_states[kZero]);
  TB_CHECK(dry.far_by_class[1] == 3 && dry.far_by_class[2] == 4,
           "classes 1 and 2 hold %u and %u FAR pages, expected every slot used (3 and 4)", dry.far_by_class[1],
           dry.far_by_class[2]);
  TB_CHECK(crafted_marked == 0, "%u pages that fit in two sectors were marked incompressible", crafted_marked);
  TB_CHECK(empty_after_quiet > empty_before_quiet, "EMPTY_RING stayed at %u with %u demotable pages left NEAR",
           empty_after_quiet, crafted_near);
  TB_CHECK(frame_bytes == 4096ULL * quiet_outcomes,
           "the engine read %llu bytes of frames in the quiet phase, but %u demotions ended",
           (unsigned long long)frame_bytes, quiet_outcomes);

  // Promotions give slots back, and the sweep fills them again
  std::vector<uint64_t> far_pages;
  for (uint64_t page : crafted)
    if (dry.entries.at(page).state == kFar) far_pages.push_back(page);
  std::map<uint64_t, unsigned> class_of_frame;
  for (uint64_t page : crafted)
    if (dry.entries.at(page).state == kNear) class_of_frame[dry.entries.at(page).frame] = page < 10 ? 1 : 2;
  uint64_t attempts[3] = {};
  bench.near.on_ar = [&](uint8_t id, uint64_t addr, unsigned len) {
    if ((id >> 6) != 3 || addr < l.frame_base || addr >= l.frame_addr(l.frame_count)) return;
    auto found = class_of_frame.find((addr - l.frame_base) / 4096);
    if (found != class_of_frame.end()) attempts[found->second] += 64 * (len + 1);
  };
  bench.enable(true, true);
  for (uint64_t page : far_pages) bench.host.push(line_read(uint8_t(page), page, 0, 64));
  bench.drain(200000);

  // Class-1 pages are read faster than the hand comes round, so only class-2 pages are candidates
  uint64_t refill_end = bench.cycle + bench.args.num("quiet_cycles", 30000);
  for (unsigned turn = 0; bench.cycle < refill_end; turn++) {
    uint64_t page = crafted[turn % 10];
    bench.host.push(line_read(uint8_t(page), page, 63, 1));
    bench.run(25);
  }
  bench.drain(200000);
  quiesce(bench);
  bench.near.on_ar = nullptr;
  uint32_t demotions_refilled = read_counter(bench, MTC_CNT_DEMOTION);
  TableView refilled = flushed_table(bench);
  tb_note("empty_ring_storm: after %zu promotions: FAR by class 1 and 2 = %u %u, DEMOTION %u (+%u), EMPTY_RING %u, "
          "frames read of pages left NEAR in class 1 %llu and class 2 %llu",
          far_pages.size(), refilled.far_by_class[1], refilled.far_by_class[2], demotions_refilled,
          demotions_refilled - demotions_dry, read_counter(bench, MTC_CNT_EMPTY_RING),
          (unsigned long long)(attempts[1] / 4096), (unsigned long long)(attempts[2] / 4096));
  TB_CHECK(refilled.far_by_class[2] == 4,
           "after the promotions class 2 holds %u FAR pages while %llu demotions of its pages ran, expected 4",
           refilled.far_by_class[2], (unsigned long long)(attempts[2] / 4096));
  TB_CHECK(demotions_refilled - demotions_dry >= 4, "%u demotions after four class-2 slots came back",
           demotions_refilled - demotions_dry);

  // Class 1 is left alone again and fills its three slots
  bench.enable(true, true);
  bench.run(bench.args.num("quiet_cycles", 30000));
  quiesce(bench);
  TableView settled = flushed_table(bench);
  tb_note("empty_ring_storm: class 1 left alone: FAR by class 1 and 2 = %u %u, DEMOTION %u, EMPTY_RING %u",
          settled.far_by_class[1], settled.far_by_class[2], read_counter(bench, MTC_CNT_DEMOTION),
          read_counter(bench, MTC_CNT_EMPTY_RING));
  TB_CHECK(settled.far_by_class[1] == 3 && settled.far_by_class[2] == 4,
           "classes 1 and 2 hold %u and %u FAR pages once the sweep runs alone, expected 3 and 4",
           settled.far_by_class[1], settled.far_by_class[2]);

  // Nothing hung, nothing was lost, and no error was reported
  auto counters = bench.read_counters();
  TB_CHECK(counters[MTC_CNT_JOB_TIMEOUT] == 0 && counters[MTC_CNT_ALLOC_FAULT] == 0,
           "JOB_TIMEOUT %u ALLOC_FAULT %u", counters[MTC_CNT_JOB_TIMEOUT], counters[MTC_CNT_ALLOC_FAULT]);
  expect_clean_log(bench, "empty_ring_storm");
  read_back_and_audit(bench, all, "empty_ring_storm");
  print_stats(bench, "empty_ring_storm");
}

// Double entries, indices past their region and malformed words in the rings, and a slot two entries share
TOP_TEST(alloc_ring_faults) {
  Layout& l = bench.model.layout;
  l.page_count = 256;
  l.frame_count = 64;
  for (unsigned c = 1; c < 8; c++) l.class_slot_count[c] = 4;
  l.class_slot_count[1] = 32;
  l.class_slot_count[2] = 32;
  bench.clear_table();

  // Frames 0 to 19 belong to NEAR pages, and the sweep later demotes the class-2 ones
  std::vector<uint64_t> near_pages, far_pages, zero_pages;
  for (uint64_t page = 0; page < 12; page++) bench.preload_near(page, headed_page(bench.rng, kMediumHead));
  for (uint64_t page = 12; page < 20; page++) bench.preload_near(page, random_page(bench.rng));
  for (uint64_t page = 0; page < 20; page++) near_pages.push_back(page);

  // Class-2 slots 0 to 5, and one class-1 slot that two entries name
  for (uint64_t page = 100; page < 106; page++) {
    auto loaded = bench.preload_far(page, headed_page(bench.rng, kMediumHead));
    TB_CHECK(loaded.size_class == 2, "page %llu preloaded in class %u", (unsigned long long)page, loaded.size_class);
    far_pages.push_back(page);
  }
  const uint64_t shared_first = 110, shared_second = 111;
  auto shared_content = headed_page(bench.rng, kSmallHead);
  auto shared = bench.preload_far(shared_first, shared_content);
  TB_CHECK(shared.size_class == 1, "shared page preloaded in class %u", shared.size_class);
  bench.write_raw_entry(shared_second, bench.read_raw_entry(shared_first));
  bench.model.set_content(shared_second, shared_content);

  // A FAR entry whose sector is not the first of a class-2 slot
  const uint64_t misaligned = 120;
  EntryFields bad;
  bad.state = kFar;
  bad.size_class = 2;
  bad.length = 700;
  bad.sector = uint32_t(l.class_sector_base[2] + 2 * 10 + 1);
  bench.write_entry(misaligned, bad);
  bench.model.page(misaligned).quarantined_since = 0;

  for (uint64_t page = 200; page < 216; page++) {
    bench.preload_zero(page);
    zero_pages.push_back(page);
  }

  // Bump 24 for frames and 8 for class 2, so frames 20 to 23 and slots 6 and 7 are free in the rings
  std::map<unsigned, std::vector<uint32_t>> rings;
  rings[0] = {20, 21, 21, 22, 200, 30, 0x20000017u, 23, 5};
  rings[2] = {6, 7, 7, 100, 12, 3, 0xE0000006u};
  std::map<unsigned, uint32_t> bumps = {{0, 24}, {2, 8}};
  std::multiset<std::pair<unsigned, uint32_t>> expected = {
      {MTC_ERR_ALLOC_DOUBLE_USE, 21},
      {MTC_ERR_ALLOC_RANGE, 200},
      {MTC_ERR_ALLOC_RANGE, 30},
      {MTC_ERR_ALLOC_RANGE, 0x17},
      {MTC_ERR_ALLOC_DOUBLE_USE, 5},
      {MTC_ERR_ALLOC_DOUBLE_USE, (2u << 29) | 7},
      {MTC_ERR_ALLOC_RANGE, (2u << 29) | 100},
      {MTC_ERR_ALLOC_RANGE, (2u << 29) | 12},
      {MTC_ERR_ALLOC_DOUBLE_USE, (2u << 29) | 3},
      {MTC_ERR_ALLOC_RANGE, (2u << 29) | 6},
      {MTC_ERR_ALLOC_DOUBLE_FREE, (1u << 29) | 0},
  };
  // No page owns the slot around the misaligned sector until the storm
  uint64_t misaligned_reads = 0;
  bench.far.on_ar = [&](uint8_t, uint64_t addr, unsigned) {
    if (addr / kSectorBytes >= bad.sector - 1 && addr / kSectorBytes <= bad.sector) misaligned_reads++;
  };
  start_with_rings(bench, rings, bumps, false);
  bench.run(3000);
  uint32_t ring_faults = read_counter(bench, MTC_CNT_ALLOC_FAULT);
  auto log = bench.pop_log();
  tb_note("alloc_ring_faults: ALLOC_FAULT %u and %zu log entries after the refills", ring_faults, log.size());

  // Both pages of the shared slot come near, so the slot is freed twice
  bench.host.push(line_read(1, shared_first, 0, 64));
  bench.drain();
  tb_note("alloc_ring_faults: first page of the shared slot read back at cycle %llu", (unsigned long long)bench.cycle);
  bench.run(bench.args.num("shared_gap", 3000));
  bench.host.push(line_read(2, shared_second, 0, 64));
  bench.host.push(line_read(3, misaligned, 0, 4));
  bench.drain();
  for (uint64_t page : zero_pages) bench.host.push(line_write(bench.rng, uint8_t(page), page, bench.rng.below(64), 1));
  for (uint64_t page : far_pages) bench.host.push(line_read(uint8_t(page), page, 0, 64));
  bench.drain();
  bench.run(3000);
  TB_CHECK(bench.far.stats.reads > 0, "no far read at all");
  TB_CHECK(!(bench.command(MTC_OP_RELEASE, misaligned) & MTC_CMD_STATUS_ERROR), "RELEASE failed");
  bench.model.release(misaligned, bench.cycle);

  bench.far.on_ar = nullptr;

  // Demotion storm over the repaired rings, with host traffic
  set_policy(bench, 65, 65, 0, 0x100000, 0x100000);
  bench.enable(true, true);
  std::vector<uint64_t> pages = near_pages;
  pages.insert(pages.end(), far_pages.begin(), far_pages.end());
  pages.insert(pages.end(), zero_pages.begin(), zero_pages.end());
  pages.push_back(shared_first);
  pages.push_back(shared_second);
  pages.push_back(misaligned);
  uint64_t end = bench.cycle + bench.args.num("storm_cycles", 30000);
  while (bench.cycle < end) {
    uint64_t page = pages[bench.rng.below(unsigned(pages.size()))];
    unsigned lines = bench.rng.range(1, 8);
    bench.host.push(line_read(uint8_t(bench.rng.below(32)), page, bench.rng.below(64 - lines + 1), lines));
    bench.run(bench.rng.range(20, 300));
  }
  bench.drain(200000);
  quiesce(bench);

  // Every fault logged once with its code and slot, and nothing else from the allocator
  auto counters = bench.read_counters();
  auto later = bench.pop_log();
  log.insert(log.end(), later.begin(), later.end());
  std::multiset<std::pair<unsigned, uint32_t>> seen;
  bool range_logged = false;
  for (auto& entry : log) {
    tb_note("alloc_ring_faults: log code %u source %u page %#llx syndrome %#x", entry.code, entry.source,
            (unsigned long long)entry.page, entry.syndrome);
    if (entry.code == MTC_ERR_META_RANGE && entry.page == misaligned) range_logged = true;
    if (entry.code < MTC_ERR_ALLOC_DOUBLE_FREE || entry.code > MTC_ERR_ALLOC_RANGE) continue;
    TB_CHECK(entry.source == MTC_SRC_ALLOC && entry.page == 0, "allocator fault logged with source %u page %#llx",
             entry.source, (unsigned long long)entry.page);
    seen.insert({entry.code, entry.syndrome});
  }
  for (auto& fault : expected)
    TB_CHECK(seen.count(fault) >= expected.count(fault), "no log entry with code %u syndrome %#x", fault.first,
             fault.second);
  TB_CHECK(seen.size() == expected.size(), "%zu allocator faults logged, expected %zu", seen.size(),
           expected.size());
  tb_note("alloc_ring_faults: ALLOC_FAULT %u (%u from the rings), DEMOTION %u PROMOTION %u EMPTY_RING %u, IRQ_STATUS "
          "%#x",
          counters[MTC_CNT_ALLOC_FAULT], ring_faults, counters[MTC_CNT_DEMOTION], counters[MTC_CNT_PROMOTION],
          counters[MTC_CNT_EMPTY_RING], bench.apb_read(MTC_IRQ_STATUS));
  TB_CHECK(ring_faults == 10, "ALLOC_FAULT %u after the refills, expected 10", ring_faults);
  TB_CHECK(counters[MTC_CNT_ALLOC_FAULT] == expected.size(), "ALLOC_FAULT %u, expected %zu",
           counters[MTC_CNT_ALLOC_FAULT], expected.size());
  TB_CHECK(bench.apb_read(MTC_IRQ_STATUS) & MTC_IRQ_ALLOC, "ALLOC interrupt status not set");
  TB_CHECK(range_logged, "the misaligned FAR entry was not logged as META_RANGE");
  TB_CHECK(misaligned_reads == 0, "%llu far reads at the slot of the misaligned entry",
           (unsigned long long)misaligned_reads);
  TB_CHECK(counters[MTC_CNT_DEMOTION] > 0, "no demotion drew a slot from the repaired rings");
  TB_CHECK(counters[MTC_CNT_JOB_TIMEOUT] == 0, "JOB_TIMEOUT %u", counters[MTC_CNT_JOB_TIMEOUT]);

  read_back_and_audit(bench, pages, "alloc_ring_faults");
  print_stats(bench, "alloc_ring_faults");
}

// Host reads and writes of referenced FAR pages while the sweep promotes the same pages
TOP_TEST(race_sweep_demand) {
  Layout& l = bench.model.layout;
  l.page_count = 256;
  l.frame_count = 128;
  bench.clear_table();
  preload_near_range(bench, 0, 8);
  const unsigned count = 48;
  auto contents = compressible_corpus(count);
  std::vector<uint64_t> far_pages;
  for (unsigned i = 0; i < count; i++) {
    uint64_t page = 64 + i;
    bench.preload_far(page, contents[i], i % 3 == 2);
    mark_referenced(bench, page);
    far_pages.push_back(page);
  }
  bench.start();
  set_policy(bench, 0, 0, 64, 0x100000, 0x100000);
  bench.enable(true, true);

  // Every page gets a few requests at random times over the sweep's first turns
  unsigned writes = 0;
  std::vector<std::pair<uint64_t, uint64_t>> schedule;
  uint64_t span = bench.args.num("span", 20000);
  for (uint64_t page : far_pages)
    for (unsigned k = bench.rng.range(1, 3); k; k--) schedule.push_back({bench.cycle + bench.rng.below(unsigned(span)), page});
  std::sort(schedule.begin(), schedule.end());
  for (auto& [when, page] : schedule) {
    if (when > bench.cycle) bench.run(when - bench.cycle);
    uint8_t id = uint8_t(bench.rng.below(32));
    if (bench.rng.chance(unsigned(bench.args.num("write_percent", 25)))) {
      bench.host.push(line_write(bench.rng, id, page, bench.rng.below(64), 1));
      writes++;
    } else {
      unsigned lines = bench.rng.range(1, 16);
      bench.host.push(line_read(id, page, bench.rng.below(64 - lines + 1), lines));
    }
  }
  bench.drain(200000);
  uint64_t start = bench.cycle;
  while (read_counter(bench, MTC_CNT_PROMOTION) < count && bench.cycle - start < 40000) bench.run(200);
  quiesce(bench);

  auto counters = bench.read_counters();
  tb_note("race_sweep_demand: %zu requests (%u writes), PROMOTION %u PREEMPT %u SERVE %u DEMOTION %u JOB_TIMEOUT %u",
          schedule.size(), writes, counters[MTC_CNT_PROMOTION], counters[MTC_CNT_PREEMPT], counters[MTC_CNT_SERVE],
          counters[MTC_CNT_DEMOTION], counters[MTC_CNT_JOB_TIMEOUT]);
  TB_CHECK(counters[MTC_CNT_PROMOTION] == count, "PROMOTION %u for %u pages that each come near once",
           counters[MTC_CNT_PROMOTION], count);
  TB_CHECK(counters[MTC_CNT_SERVE] == 0 && counters[MTC_CNT_DEMOTION] == 0, "SERVE %u DEMOTION %u with frames free",
           counters[MTC_CNT_SERVE], counters[MTC_CNT_DEMOTION]);
  TB_CHECK(counters[MTC_CNT_JOB_TIMEOUT] == 0 && counters[MTC_CNT_ALLOC_FAULT] == 0,
           "JOB_TIMEOUT %u ALLOC_FAULT %u", counters[MTC_CNT_JOB_TIMEOUT], counters[MTC_CNT_ALLOC_FAULT]);
  expect_clean_log(bench, "race_sweep_demand");
  for (uint64_t page : far_pages) bench.host.push(line_read(uint8_t(page), page, 0, 64));
  bench.drain(200000);
  bench.audit();
  TableView table = read_table(bench);
  for (uint64_t page : far_pages)
    TB_CHECK(table.entries.at(page).state == kNear, "page %llu is %s after the run", (unsigned long long)page,
             state_name(table.entries.at(page).state));
  expect_free_frames(bench, table, "race_sweep_demand");
  save_and_audit(bench, "race_sweep_demand");
  print_stats(bench, "race_sweep_demand");
}

// Host writes land on pages under demotion, many of them between compression and commit
TOP_TEST(race_write_commit) {
  Layout& l = bench.model.layout;
  l.page_count = 256;
  l.frame_count = 64;
  bench.clear_table();
  auto contents = compressible_corpus(40, 8);
  std::vector<uint64_t> pages;
  std::map<uint64_t, uint64_t> page_of_frame;
  for (unsigned i = 0; i < 48; i++) {
    auto content = i < 40 ? contents[i] : i < 44 ? std::make_shared<PageBytes>() : random_page(bench.rng);
    page_of_frame[bench.preload_near(i, content)] = i;
    pages.push_back(i);
  }

  // Slow far tier, so each compressed page waits between its stream and its commit
  bench.far.config.latency_min = 60;
  bench.far.config.latency_max = bench.rng.range(200, 1000);
  bench.start();
  set_policy(bench, 65, 65, 0, 0x100000, 0x100000);

  // A demotion's first frame read names its page while the page has not moved yet
  std::vector<std::pair<uint64_t, uint64_t>> aimed;
  bench.near.on_ar = [&](uint8_t id, uint64_t addr, unsigned) {
    if ((id >> 6) != 3 || addr < l.frame_base || (addr - l.frame_base) % 4096) return;
    auto found = page_of_frame.find((addr - l.frame_base) / 4096);
    if (found != page_of_frame.end() && bench.rng.chance(50))
      aimed.push_back({bench.cycle + bench.rng.below(1500), found->second});
  };
  bench.enable(true, true);

  unsigned writes = 0, aimed_writes = 0;
  uint64_t end = bench.cycle + bench.args.num("storm_cycles", 40000);
  while (bench.cycle < end) {
    for (size_t i = 0; i < aimed.size();) {
      if (aimed[i].first > bench.cycle) {
        i++;
        continue;
      }
      bench.host.push(line_write(bench.rng, uint8_t(bench.rng.below(16)), aimed[i].second, bench.rng.below(64), 1));
      aimed[i] = aimed.back();
      aimed.pop_back();
      writes++;
      aimed_writes++;
    }
    uint64_t page = pages[bench.rng.below(unsigned(pages.size()))];
    if (bench.rng.chance(60)) {
      unsigned lines = bench.rng.range(1, 2);
      bench.host.push(line_write(bench.rng, uint8_t(16 + bench.rng.below(16)), page, bench.rng.below(63), lines));
      writes++;
    } else {
      unsigned lines = bench.rng.range(1, 8);
      bench.host.push(line_read(uint8_t(32 + bench.rng.below(16)), page, bench.rng.below(64 - lines + 1), lines));
    }
    bench.run(bench.rng.range(10, 250));
  }
  bench.near.on_ar = nullptr;
  bench.drain(200000);
  quiesce(bench, 12000);

  auto counters = bench.read_counters();
  tb_note("race_write_commit: far latency up to %u, %u writes (%u aimed at demotions), ABORT %u DEMOTION %u ZERO_PAGE %u "
          "INCOMPRESSIBLE %u PROMOTION %u EMPTY_RING %u JOB_TIMEOUT %u",
          bench.far.config.latency_max, writes, aimed_writes, counters[MTC_CNT_ABORT], counters[MTC_CNT_DEMOTION],
          counters[MTC_CNT_ZERO_PAGE], counters[MTC_CNT_INCOMPRESSIBLE], counters[MTC_CNT_PROMOTION],
          counters[MTC_CNT_EMPTY_RING], counters[MTC_CNT_JOB_TIMEOUT]);
  TB_CHECK(counters[MTC_CNT_ABORT] > 0, "no demotion was aborted, so the race was not reached");
  TB_CHECK(counters[MTC_CNT_ABORT] <= writes, "ABORT %u with only %u host writes", counters[MTC_CNT_ABORT], writes);
  TB_CHECK(counters[MTC_CNT_DEMOTION] > 0, "no demotion committed");
  TB_CHECK(counters[MTC_CNT_JOB_TIMEOUT] == 0 && counters[MTC_CNT_ALLOC_FAULT] == 0,
           "JOB_TIMEOUT %u ALLOC_FAULT %u", counters[MTC_CNT_JOB_TIMEOUT], counters[MTC_CNT_ALLOC_FAULT]);
  expect_clean_log(bench, "race_write_commit");

  // The audit decodes every FAR stream with liblz4, so a commit that lost a write shows there too
  read_back_and_audit(bench, pages, "race_write_commit");
  print_stats(bench, "race_write_commit");
}

// Background bytes at the ports against BW_BYTES and BW_BURST, with demand reads in the same run
TOP_TEST(bw_cap) {
  Layout& l = bench.model.layout;
  l.page_count = 512;
  l.frame_count = 96;
  bench.clear_table();
  auto contents = compressible_corpus(72);
  for (unsigned i = 0; i < 32; i++) bench.preload_near(i, contents[i]);
  for (unsigned i = 0; i < 32; i++) {
    bench.preload_far(100 + i, contents[32 + i], i % 3 == 2);
    mark_referenced(bench, 100 + i);
  }

  // Demand pages are not referenced, so only a host read brings them near
  struct Demand {
    uint64_t page, first_sector, end_sector;
    uint64_t start = 0, end = 0, latency = 0;
  };
  std::vector<Demand> demands;
  for (unsigned i = 0; i < 8; i++) {
    auto loaded = bench.preload_far(200 + i, contents[64 + i]);
    demands.push_back(Demand{loaded.page, loaded.sector, uint64_t(loaded.sector) + loaded.size_class});
  }
  bench.start();
  bench.host.config.rready_percent = 100;

  // Unloaded demand latency
  uint64_t baseline = 0;
  for (unsigned i = 0; i < 2; i++) {
    auto read = line_read(uint8_t(i), demands[i].page, 0, 64);
    bench.host.push(read);
    bench.drain();
    baseline = std::max(baseline, read->done_cycle - read->accept_cycle);
  }

  const uint32_t rate = uint32_t(bench.args.num("bw_bytes", MTC_BW_BYTES_RESET));
  const uint32_t burst = uint32_t(bench.args.num("bw_burst", MTC_BW_BURST_RESET));
  const uint64_t window = 1024;
  set_policy(bench, uint32_t(l.frame_count + 1), 0, 0, rate, burst);
  MigrationTraffic traffic;
  traffic.attach(bench);
  uint64_t start = bench.cycle;
  uint32_t jobs_before = read_counter(bench, MTC_CNT_DEMOTION) + read_counter(bench, MTC_CNT_ZERO_PAGE) +
                         read_counter(bench, MTC_CNT_INCOMPRESSIBLE) + read_counter(bench, MTC_CNT_PROMOTION);
  bench.enable(true, true);
  unsigned windows = unsigned(bench.args.num("windows", 30));
  bench.run(windows * window);
  uint32_t jobs_alone = read_counter(bench, MTC_CNT_DEMOTION) + read_counter(bench, MTC_CNT_ZERO_PAGE) +
                        read_counter(bench, MTC_CNT_INCOMPRESSIBLE) + read_counter(bench, MTC_CNT_PROMOTION) -
                        jobs_before;

  // Demand reads one at a time while the background load runs
  for (unsigned i = 2; i < demands.size(); i++) {
    bench.run(bench.rng.range(1000, 3000));
    auto read = line_read(uint8_t(i), demands[i].page, 0, 64);
    bench.host.push(read);
    bench.drain();
    demands[i].start = read->accept_cycle;
    demands[i].end = read->done_cycle + 1000;
    demands[i].latency = read->done_cycle - read->accept_cycle;
  }
  bench.run(windows * window);
  bench.enable(true, false);
  uint64_t stop = bench.cycle;
  bench.run(8000);
  uint64_t finish = bench.cycle;
  uint32_t jobs_after = read_counter(bench, MTC_CNT_DEMOTION) + read_counter(bench, MTC_CNT_ZERO_PAGE) +
                        read_counter(bench, MTC_CNT_INCOMPRESSIBLE) + read_counter(bench, MTC_CNT_PROMOTION);

  // Demand far reads are known by their sectors, and a demand promotion writes exactly one frame
  struct Counted {
    uint64_t cycle;
    unsigned near, far;
  };
  std::vector<Counted> background;
  uint64_t total = 0, demand_far = 0;
  for (auto& event : traffic.events) {
    bool is_demand = false;
    if (event.far && !event.write)
      for (auto& d : demands)
        if (d.start && event.cycle >= d.start && event.cycle <= d.end && event.addr >= d.first_sector * kSectorBytes &&
            event.addr < d.end_sector * kSectorBytes)
          is_demand = true;
    if (is_demand) {
      demand_far += event.bytes;
      continue;
    }
    background.push_back(Counted{event.cycle, event.far ? 0 : event.bytes, event.far ? event.bytes : 0});
    total += event.bytes;
  }
  auto overlapping = [&](uint64_t low, uint64_t high) {
    unsigned jobs = 0;
    for (auto& d : demands)
      if (d.start && d.start <= high && d.end >= low) jobs++;
    return jobs;
  };

  // Every 1,024-cycle window, starting at each grant
  uint64_t worst = 0, worst_near = 0, worst_far = 0, worst_cycle = 0, peak_near = 0, peak_far = 0;
  uint64_t total_near = 0, total_far = 0;
  size_t last = 0;
  uint64_t near_sum = 0, far_sum = 0;
  for (size_t first = 0; first < background.size(); first++) {
    while (last < background.size() && background[last].cycle < background[first].cycle + window) {
      near_sum += background[last].near;
      far_sum += background[last].far;
      last++;
    }
    uint64_t allowance = 4096ULL * overlapping(background[first].cycle, background[first].cycle + window - 1);
    uint64_t near_counted = near_sum > allowance ? near_sum - allowance : 0;
    uint64_t counted = far_sum + near_counted;
    peak_near = std::max(peak_near, near_counted);
    peak_far = std::max(peak_far, far_sum);
    if (counted > worst) {
      worst = counted;
      worst_near = near_sum;
      worst_far = far_sum;
      worst_cycle = background[first].cycle;
    }
    near_sum -= background[first].near;
    far_sum -= background[first].far;
    total_near += background[first].near;
    total_far += background[first].far;
  }
  uint64_t cycles = stop - start;
  uint64_t demand_jobs = demands.size() - 2;
  uint64_t total_bound = burst + uint64_t(rate) * ((finish - start) / window + 1) + 4096 * demand_jobs;
  uint64_t worst_latency = 0;
  std::string latencies;
  for (auto& d : demands)
    if (d.start) {
      worst_latency = std::max(worst_latency, d.latency);
      latencies += " " + std::to_string(d.latency);
    }
  auto counters = bench.read_counters();
  tb_note("bw_cap: BW_BYTES %u BW_BURST %u over %llu cycles: %zu background grants, %llu bytes (%.0f per 1,024 "
          "cycles), worst window %llu bytes (near %llu, far %llu) at cycle %llu against %llu, %u jobs committed (%u "
          "before the demand reads)",
          rate, burst, (unsigned long long)cycles, background.size(), (unsigned long long)total,
          double(total) * window / double(cycles), (unsigned long long)worst, (unsigned long long)worst_near,
          (unsigned long long)worst_far, (unsigned long long)worst_cycle, (unsigned long long)(rate + burst),
          jobs_after - jobs_before, jobs_alone);
  tb_note("bw_cap: near port alone %llu bytes (worst window %llu), far port alone %llu bytes (worst window %llu)",
          (unsigned long long)total_near, (unsigned long long)peak_near, (unsigned long long)total_far,
          (unsigned long long)peak_far);
  tb_note("bw_cap: demand read latency %llu cycles unloaded, under the cap:%s (far bytes of demand jobs %llu), "
          "DEMOTION %u PROMOTION %u PREEMPT %u JOB_TIMEOUT %u",
          (unsigned long long)baseline, latencies.c_str(), (unsigned long long)demand_far, counters[MTC_CNT_DEMOTION],
          counters[MTC_CNT_PROMOTION], counters[MTC_CNT_PREEMPT], counters[MTC_CNT_JOB_TIMEOUT]);
  TB_CHECK(worst <= uint64_t(rate) + burst, "%llu background bytes in the 1,024 cycles from %llu, BW_BYTES %u plus "
           "BW_BURST %u allow %llu",
           (unsigned long long)worst, (unsigned long long)worst_cycle, rate, burst,
           (unsigned long long)(uint64_t(rate) + burst));
  TB_CHECK(total <= total_bound, "%llu background bytes over %llu cycles, the bucket allows %llu",
           (unsigned long long)total, (unsigned long long)(finish - start), (unsigned long long)total_bound);
  if (rate > 0)
    TB_CHECK(jobs_alone > 0, "no background job committed in %u windows at %u bytes per 1,024 cycles", windows,
             rate);
  TB_CHECK(worst_latency <= 2 * baseline + 1000, "a demand read took %llu cycles under the cap, %llu unloaded",
           (unsigned long long)worst_latency, (unsigned long long)baseline);
  for (auto& d : demands) bench.host.push(line_read(uint8_t(d.page), d.page, 0, 64));
  bench.drain(200000);
  print_stats(bench, "bw_cap");
  bench.audit();
}
