#include <algorithm>
#include <set>

#include "mtc_regs.h"
#include "races.h"

namespace {

constexpr unsigned kSmallPageHead = 250;    // class 1
constexpr unsigned kLargerPageHead = 1100;  // class 3

}  // namespace

// More dry pages than the table holds, a dry page rewritten, the sweep stopped
TOP_TEST(dry_table_overflow) {
  Layout& l = bench.model.layout;
  l.page_count = 128;
  l.frame_count = 48;
  for (unsigned c = 1; c < 8; c++) l.class_slot_count[c] = 4;
  l.class_slot_count[1] = 2;
  bench.clear_table();
  const uint64_t small_pages = 22;
  FrameReads reads;
  for (uint64_t page = 0; page < small_pages; page++) {
    auto content = headed_page(bench.rng, kSmallPageHead);
    TB_CHECK(lz4_length(*content) <= 400, "page %llu packs to %d bytes", (unsigned long long)page,
             lz4_length(*content));
    reads.page_of_frame[bench.preload_near(page, content)] = page;
  }
  bench.start();
  reads.attach(bench);
  set_policy(bench, 49, 49, 0, 0x100000, 0x100000);
  bench.enable(true, true);
  const uint64_t quiet = bench.args.num("quiet_cycles", 40000);

  // Two slots taken, then 20 pages of a dry class
  bench.run(quiet);
  TableView table = flushed_table(bench);
  std::vector<uint64_t> dry;
  for (uint64_t page = 0; page < small_pages; page++)
    if (table.entries.at(page).state == kNear) dry.push_back(page);
  unsigned once = 0, again = 0;
  for (uint64_t page : dry) {
    once += reads.count[page] == 1;
    again += reads.count[page] > 1;
  }
  uint32_t empty = read_counter(bench, MTC_CNT_EMPTY_RING);
  tb_note("dry_table_overflow: %zu dry class-1 pages, %u compressed once, %u more often, EMPTY_RING %u, "
          "class 1 FAR %u",
          dry.size(), once, again, empty, table.far_by_class[1]);
  TB_CHECK(table.far_by_class[1] == 2 && dry.size() == small_pages - 2, "class 1 holds %u FAR pages, %zu NEAR",
           table.far_by_class[1], dry.size());
  TB_CHECK(once >= 16, "only %u dry pages were compressed exactly once, the table holds 16", once);
  TB_CHECK(again >= 1 && again <= dry.size() - 16, "%u dry pages were compressed more than once, %zu left out",
           again, dry.size() - 16);
  std::string once_pages;
  for (uint64_t page : dry)
    if (reads.count[page] == 1) once_pages += " " + std::to_string(page);
  tb_note("dry_table_overflow: pages compressed once:%s", once_pages.c_str());
  if (bench.args.num("exact_count", 1))
    TB_CHECK(once == 16 && again == dry.size() - 16, "%u dry pages were compressed once and %u on every turn, but "
             "the table holds 16 and %zu pages are left out",
             once, again, dry.size() - 16);

  // A dry page rewritten by the host packs to class 3 now
  uint64_t rewritten = 0;
  for (uint64_t page : dry)
    if (reads.count[page] == 1) rewritten = page;
  bench.host.push(line_write(bench.rng, 7, rewritten, 4, (kLargerPageHead - 256) / 64));
  bench.drain();
  bench.run(quiet);
  table = flushed_table(bench);
  const EntryFields& moved = table.entries.at(rewritten);
  tb_note("dry_table_overflow: rewritten page %llu is %s in class %u", (unsigned long long)rewritten,
          state_name(moved.state), moved.size_class);
  TB_CHECK(moved.state == kFar && moved.size_class == 3, "rewritten dry page %llu is %s in class %u, expected FAR "
           "in class 3",
           (unsigned long long)rewritten, state_name(moved.state), moved.size_class);

  // Stopping the sweep empties the table, so every dry page is tried again
  quiesce(bench);
  reads.count.clear();
  bench.enable(true, true);
  bench.run(quiet);
  unsigned retried = 0, still_dry = 0;
  table = flushed_table(bench);
  for (uint64_t page : dry) {
    if (table.entries.at(page).state != kNear) continue;
    still_dry++;
    retried += reads.count[page] >= 1;
  }
  tb_note("dry_table_overflow: after a restart of the sweep %u of %u dry pages were compressed again", retried,
          still_dry);
  TB_CHECK(retried == still_dry, "only %u of %u dry pages were tried after the sweep was restarted", retried,
           still_dry);

  quiesce(bench);
  auto counters = bench.read_counters();
  TB_CHECK(counters[MTC_CNT_JOB_TIMEOUT] == 0 && counters[MTC_CNT_ALLOC_FAULT] == 0, "JOB_TIMEOUT %u ALLOC_FAULT %u",
           counters[MTC_CNT_JOB_TIMEOUT], counters[MTC_CNT_ALLOC_FAULT]);
  expect_log_pages(bench, "dry_table_overflow", {});
  bench.near.on_ar = nullptr;
  bench.audit();
  read_back(bench, small_pages);
  bench.audit();
  print_stats(bench, "dry_table_overflow");
}

// A class-1 slot freed while the one dry page of the class gets its empty answer
TOP_TEST(dry_free_race) {
  Layout& l = bench.model.layout;
  l.page_count = 128;
  l.frame_count = 40;
  for (unsigned c = 1; c < 8; c++) l.class_slot_count[c] = 4;
  l.class_slot_count[1] = 2;
  bench.clear_table();
  const uint64_t small_pages = 3;
  FrameReads reads;
  for (uint64_t page = 0; page < small_pages; page++)
    reads.page_of_frame[bench.preload_near(page, headed_page(bench.rng, kSmallPageHead))] = page;
  bench.start();
  reads.attach(bench);
  set_policy(bench, 41, 41, 0, 0x100000, 0x100000);
  bench.enable(true, true);
  bench.run(bench.args.num("quiet_cycles", 20000));

  // Each round promotes a FAR page so that its free meets the dry page's empty answer. The
  // promoted page is kept hot, so only the dry page can take the freed slot.
  // The delay after the dry page's frame read moves by halving steps towards the point where
  // the free just misses the answer, which is where a lost table update would show.
  const unsigned rounds = unsigned(bench.args.num("rounds", 20));
  const uint64_t limit = bench.args.num("refill_limit", 40000);
  int64_t delay = int64_t(bench.args.num("first_delay", 150));
  int64_t step = 128;
  unsigned refilled = 0;
  std::string text;
  for (unsigned round = 0; round < rounds; round++) {
    TableView table = flushed_table(bench);
    std::vector<uint64_t> far_pages, near_pages;
    for (uint64_t page = 0; page < small_pages; page++)
      (table.entries.at(page).state == kFar ? far_pages : near_pages).push_back(page);
    TB_CHECK(far_pages.size() == 2 && near_pages.size() == 1, "round %u starts with %zu FAR and %zu NEAR pages",
             round, far_pages.size(), near_pages.size());
    if (far_pages.size() != 2 || near_pages.size() != 1) break;
    uint64_t dry = near_pages[0];
    reads.page_of_frame[table.entries.at(dry).frame] = dry;

    // A read takes the dry page out of the table, and the hand compresses it again a turn later.
    // A page that left the table already may be compressed before the read ends, so we count from here.
    unsigned seen = reads.count[dry];
    size_t reads_before = reads.order.size();
    bench.host.push(line_read(uint8_t(dry & 15), dry, 0, 1));
    bench.drain();
    tb_note("dry_free_race: round %u dry page %llu (frame %u, referenced %d)", round, (unsigned long long)dry,
            table.entries.at(dry).frame, int(table.entries.at(dry).referenced));
    uint32_t empty = read_counter(bench, MTC_CNT_EMPTY_RING);
    uint32_t demotions = read_counter(bench, MTC_CNT_DEMOTION);
    uint64_t wait_start = bench.cycle;
    while (reads.count[dry] == seen && bench.cycle - wait_start < limit) bench.run(100);
    if (reads.count[dry] == seen) {
      size_t frame_reads = reads.order.size() - reads_before;
      TableView now = flushed_table(bench);
      auto counters = bench.read_counters();
      for (uint64_t page = 0; page < small_pages; page++)
        tb_note("dry_free_race: page %llu is %s, referenced %d", (unsigned long long)page,
                state_name(now.entries.at(page).state), int(now.entries.at(page).referenced));

      // Stopping the sweep empties the table, which tells a table entry from a stalled hand
      unsigned before_restart = reads.count[dry];
      quiesce(bench);
      bench.enable(true, true);
      bench.run(limit);
      tb_note("dry_free_race: after the sweep was stopped and restarted, page %llu was compressed %u times",
              (unsigned long long)dry, reads.count[dry] - before_restart);
      TB_CHECK(false, "round %u: dry page %llu (%s, referenced %d) was not compressed in %llu cycles after a host "
               "read, %zu frame reads of any page, DEMOTION %u EMPTY_RING %u PROMOTION %u",
               round, (unsigned long long)dry, state_name(now.entries.at(dry).state),
               int(now.entries.at(dry).referenced), (unsigned long long)limit, frame_reads,
               counters[MTC_CNT_DEMOTION], counters[MTC_CNT_EMPTY_RING], counters[MTC_CNT_PROMOTION]);
      break;
    }
    uint64_t compress_start = bench.cycle;
    bench.run(uint64_t(std::max<int64_t>(0, delay)));
    uint64_t promoted = far_pages[bench.rng.below(2)];
    auto promotion = line_read(uint8_t(promoted & 15), promoted, 0, 1);
    bench.host.push(promotion);

    // Empty answer and promotion return, as seen from here
    uint64_t empty_cycle = 0;
    uint64_t start = bench.cycle;
    unsigned turn = 0;
    while (read_counter(bench, MTC_CNT_DEMOTION) == demotions && bench.cycle - start < limit) {
      if (!empty_cycle && read_counter(bench, MTC_CNT_EMPTY_RING) > empty) empty_cycle = bench.cycle;
      if (promotion->done && bench.cycle % 150 == 0)
        bench.host.push(line_read(uint8_t(promoted & 15), promoted, unsigned(turn++ % 64), 1));
      bench.run(1);
    }
    bool done = read_counter(bench, MTC_CNT_DEMOTION) > demotions;
    refilled += done;
    tb_note("dry_free_race: round %u promoted page %llu after %lld cycles, %s", round,
            (unsigned long long)promoted, (long long)delay, empty_cycle ? "empty answer first" : "slot taken directly");
    long long gap = empty_cycle && promotion->done ? (long long)empty_cycle - (long long)promotion->done_cycle : 0;
    text += " [delay " + std::to_string(delay) + (empty_cycle ? " empty, gap " + std::to_string(gap) : " direct") +
            (done ? "]" : " stuck]");
    TB_CHECK(done, "round %u: dry page %llu compressed %llu cycles before page %llu was promoted, the freed "
             "class-1 slot stayed unused for %llu cycles",
             round, (unsigned long long)dry, (unsigned long long)(start - compress_start),
             (unsigned long long)promoted, (unsigned long long)limit);
    if (!done) break;

    // Close in on the delay at which the free just misses the empty answer
    delay += empty_cycle ? -step : step;
    step = std::max<int64_t>(1, step / 2);
  }
  tb_note("dry_free_race: %u of %u freed class-1 slots taken by the dry page; empty answer minus "
          "promotion return per round:%s",
          refilled, rounds, text.c_str());
  quiesce(bench);
  auto counters = bench.read_counters();
  TB_CHECK(counters[MTC_CNT_JOB_TIMEOUT] == 0 && counters[MTC_CNT_ALLOC_FAULT] == 0, "JOB_TIMEOUT %u ALLOC_FAULT %u",
           counters[MTC_CNT_JOB_TIMEOUT], counters[MTC_CNT_ALLOC_FAULT]);
  expect_log_pages(bench, "dry_free_race", {});
  bench.near.on_ar = nullptr;
  bench.audit();
  read_back(bench, small_pages);
  bench.audit();
  print_stats(bench, "dry_free_race");
}

// Zero fills and RELEASE commands of one class in the same cycles, so that frames move between the prefetch, the
// ring and the bump pointer while refills run
TOP_TEST(alloc_prefetch_churn) {
  Layout& l = bench.model.layout;
  l.page_count = 256;
  l.frame_count = 48;
  bench.clear_table();
  const uint64_t zero_first = 64;
  std::set<uint64_t> near_set, zero_set;
  for (uint64_t page = 0; page < 36; page++) {
    bench.preload_near(page, random_page(bench.rng));
    near_set.insert(page);
  }
  for (uint64_t page = zero_first; page < zero_first + 64; page++) {
    bench.preload_zero(page);
    zero_set.insert(page);
  }
  bench.start();
  const unsigned rounds = unsigned(bench.args.num("rounds", 8));
  unsigned releases = 0, fills = 0;
  for (unsigned round = 0; round < rounds; round++) {
    // Writes to ZERO pages first, then releases while their zero fills run
    unsigned writes = bench.rng.range(4, 14);
    unsigned frees = bench.rng.range(4, 14);
    std::vector<uint64_t> writes_to(zero_set.begin(), zero_set.end());
    std::vector<uint64_t> frees_of(near_set.begin(), near_set.end());
    for (size_t i = writes_to.size(); i > 1; i--) std::swap(writes_to[i - 1], writes_to[bench.rng.below(unsigned(i))]);
    for (size_t i = frees_of.size(); i > 1; i--) std::swap(frees_of[i - 1], frees_of[bench.rng.below(unsigned(i))]);
    uint32_t free_frames = bench.apb_read(MTC_FREE_FRAMES);
    writes = std::min<unsigned>({writes, unsigned(writes_to.size()), free_frames});
    frees = std::min<unsigned>(frees, unsigned(frees_of.size()));
    for (unsigned i = 0; i < writes; i++) {
      bench.host.push(line_write(bench.rng, uint8_t(i & 15), writes_to[i], i % 64, 1));
      zero_set.erase(writes_to[i]);
      near_set.insert(writes_to[i]);
    }
    bench.run(bench.rng.below(40));
    for (unsigned i = 0; i < frees; i++) {
      uint32_t status = bench.command(MTC_OP_RELEASE, frees_of[i]);
      TB_CHECK(!(status & MTC_CMD_STATUS_ERROR), "RELEASE of page %llu failed (CMD_STATUS %#x)",
               (unsigned long long)frees_of[i], status);
      bench.model.release(frees_of[i], bench.cycle);
      near_set.erase(frees_of[i]);
      zero_set.insert(frees_of[i]);
    }
    releases += frees;
    fills += writes;
    bench.drain();
    bench.run(500);
    TableView table = flushed_table(bench);
    uint32_t free_now = bench.apb_read(MTC_FREE_FRAMES);
    TB_CHECK(free_now == l.frame_count - table.states[kNear], "round %u: FREE_FRAMES %u with %u NEAR pages of %llu "
             "frames",
             round, free_now, table.states[kNear], (unsigned long long)l.frame_count);
  }
  tb_note("alloc_prefetch_churn: %u zero fills and %u releases over %u rounds", fills, releases, rounds);
  expect_log_codes(bench, "alloc_prefetch_churn", {});
  bench.audit();
  save_and_audit(bench, "alloc_prefetch_churn");
  print_stats(bench, "alloc_prefetch_churn");
}
