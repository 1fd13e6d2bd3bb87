#include <algorithm>
#include <cstdio>
#include <map>
#include <set>

#include "Vmtc_top.h"
#include "mtc_regs.h"
#include "races.h"

namespace {

constexpr unsigned kMigrateSource = 3;
constexpr unsigned kSmallPageHead = 250;   // class 1
constexpr unsigned kLargerPageHead = 1100;  // class 3

bool is_frame_read(uint8_t id) { return (id >> 6) == kMigrateSource && ((id >> 4) & 3) == 1; }

std::vector<std::shared_ptr<PageBytes>> packable_pages(unsigned count) {
  std::vector<std::shared_ptr<PageBytes>> pages;
  for (auto& page : corpus_pages()) {
    if (page.kind != PageClass::Elf && page.kind != PageClass::Python) continue;
    auto bytes = std::make_shared<PageBytes>(page.bytes);
    int length = lz4_length(*bytes);
    if (length > 0 && length <= 2400) pages.push_back(bytes);
    if (pages.size() == count) break;
  }
  TB_CHECK(pages.size() == count, "corpus has only %zu pages under 2,400 stored bytes", pages.size());
  return pages;
}

TableView table_after_flush(Bench& bench) {
  uint32_t status = bench.command(MTC_OP_FLUSH);
  TB_CHECK(!(status & MTC_CMD_STATUS_ERROR), "FLUSH ended with an error (CMD_STATUS %#x)", status);
  return read_table(bench);
}

void read_back(Bench& bench, uint64_t pages) {
  for (uint64_t page = 0; page < pages; page++) bench.host.push(line_read(uint8_t(page & 15), page, 0, 64));
  bench.drain(200000);
}

// Demotion frame reads in grant order, by page
struct FrameReads {
  std::map<uint64_t, uint64_t> page_of_frame;
  std::vector<std::pair<uint64_t, uint64_t>> order;  // page, cycle
  std::map<uint64_t, unsigned> count;

  void attach(Bench& bench) {
    const Layout& l = bench.model.layout;
    bench.near.on_ar = [this, &bench, &l](uint8_t id, uint64_t addr, unsigned) {
      if (!is_frame_read(id) || addr < l.frame_base || addr >= l.frame_addr(l.frame_count) || addr % 4096) return;
      auto found = page_of_frame.find((addr - l.frame_base) / 4096);
      uint64_t page = found == page_of_frame.end() ? ~0ULL : found->second;
      order.push_back({page, bench.cycle});
      count[page]++;
    };
  }
};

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
    auto contents = packable_pages(unsigned(pages));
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

  uint32_t outcomes() {
    return read_counter(bench, MTC_CNT_DEMOTION) + read_counter(bench, MTC_CNT_INCOMPRESSIBLE) +
           read_counter(bench, MTC_CNT_ABORT) + read_counter(bench, MTC_CNT_EMPTY_RING) +
           read_counter(bench, MTC_CNT_ZERO_PAGE);
  }
};

void expect_log(Bench& bench, const char* name, const std::set<std::pair<unsigned, uint64_t>>& wanted) {
  std::set<std::pair<unsigned, uint64_t>> seen;
  for (auto& entry : bench.pop_log()) {
    tb_note("%s: log code %u source %u page %#llx quarantined %d", name, entry.code, entry.source,
            (unsigned long long)entry.page, entry.quarantined);
    TB_CHECK(!entry.quarantined, "%s: page %#llx quarantined", name, (unsigned long long)entry.page);
    seen.insert({entry.code, entry.page});
  }
  for (auto& item : seen)
    TB_CHECK(wanted.count(item), "%s: unexpected log code %u for page %#llx", name, item.first,
             (unsigned long long)item.second);
  for (auto& item : wanted)
    TB_CHECK(seen.count(item), "%s: no log code %u for page %#llx", name, item.first,
             (unsigned long long)item.second);
}

}  // namespace

// A host write to the page behind the first demotion
TOP_TEST(review3_second_write) {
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
  tb_note("review3_second_write: first page %llu, second page %llu written %llu cycles after its frame read; "
          "while held ABORT %u DEMOTION %u, at the end ABORT %u DEMOTION %u",
          (unsigned long long)handover.first(), (unsigned long long)target,
          (unsigned long long)bench.args.num("write_delay", 0), aborts_held, commits_held, counters[MTC_CNT_ABORT],
          counters[MTC_CNT_DEMOTION]);
  TB_CHECK(commits_held == 0, "%u demotions committed while far AWREADY was low", commits_held);
  TB_CHECK(counters[MTC_CNT_ABORT] >= 1, "the written page behind the first demotion was never aborted");
  TB_CHECK(counters[MTC_CNT_JOB_TIMEOUT] == 0, "JOB_TIMEOUT %u", counters[MTC_CNT_JOB_TIMEOUT]);
  TableView table = table_after_flush(bench);
  TB_CHECK(table.entries.at(handover.first()).state == kFar, "first page is %s, expected FAR",
           state_name(table.entries.at(handover.first()).state));
  expect_log(bench, "review3_second_write", {});
  bench.audit();
  read_back(bench, handover.pages);
  bench.audit();
  print_stats(bench, "review3_second_write");
}

// A near SLVERR on the second frame read while the first stream waits
TOP_TEST(review3_second_slverr) {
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
  tb_note("review3_second_slverr: first page %llu, SLVERR on page %llu, ended %llu cycles after the hold began; "
          "DEMOTION %u NEAR_SLVERR %u ABORT %u",
          (unsigned long long)handover.first(), (unsigned long long)injected_page,
          (unsigned long long)(ended - hold_start), counters[MTC_CNT_DEMOTION], counters[MTC_CNT_NEAR_SLVERR],
          counters[MTC_CNT_ABORT]);
  TB_CHECK(commits_held == 0, "%u demotions committed while far AWREADY was low", commits_held);
  TB_CHECK(counters[MTC_CNT_NEAR_SLVERR] == 1, "NEAR_SLVERR %u for one injected fault", counters[MTC_CNT_NEAR_SLVERR]);
  TB_CHECK(counters[MTC_CNT_JOB_TIMEOUT] == 0, "JOB_TIMEOUT %u", counters[MTC_CNT_JOB_TIMEOUT]);
  TableView table = table_after_flush(bench);
  TB_CHECK(table.entries.at(handover.first()).state == kFar, "first page is %s, expected FAR",
           state_name(table.entries.at(handover.first()).state));
  expect_log(bench, "review3_second_slverr", {{MTC_ERR_NEAR_SLVERR, injected_page}});
  bench.audit();
  read_back(bench, handover.pages);
  bench.audit();
  print_stats(bench, "review3_second_slverr");
}

// The watchdog of each demotion while far AWREADY stays low
TOP_TEST(review3_second_watchdog) {
  Handover handover(bench);
  handover.setup();
  const uint32_t timeout = uint32_t(bench.args.num("timeout", 1500));
  bench.apb_write(MTC_JOB_TIMEOUT, timeout);
  handover.begin();
  const uint64_t first_grant = handover.reads.order[0].second;
  const uint64_t second_grant = handover.reads.order[1].second;
  tb_note("review3_second_watchdog: first frame read of page %llu at cycle %llu, second of page %llu at %llu, "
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
      tb_note("review3_second_watchdog: log code %u page %#llx at %llu cycles after the first grant", entry.code,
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
  tb_note("review3_second_watchdog: JOB_TIMEOUT %u cycles, far AW held %llu cycles; first page %llu granted at 0, "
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
  print_stats(bench, "review3_second_watchdog");
}

// Reset while two demotions share the compressor, then the block is brought back
TOP_TEST(review3_handover_reset) {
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
  bench.run_until([&] { return again.outcomes() >= again.pages; }, 60000, "every page to be demoted after the reset");
  quiesce(bench);
  auto counters = bench.read_counters();
  tb_note("review3_handover_reset: reset %llu cycles after the second frame read; afterwards DEMOTION %u "
          "INCOMPRESSIBLE %u ABORT %u",
          (unsigned long long)bench.args.num("reset_delay", 300), counters[MTC_CNT_DEMOTION],
          counters[MTC_CNT_INCOMPRESSIBLE], counters[MTC_CNT_ABORT]);
  TB_CHECK(counters[MTC_CNT_DEMOTION] == again.pages, "DEMOTION %u of %llu packable pages after the reset",
           counters[MTC_CNT_DEMOTION], (unsigned long long)again.pages);
  expect_log(bench, "review3_handover_reset", {});
  bench.audit();
  read_back(bench, again.pages);
  bench.audit();
  print_stats(bench, "review3_handover_reset");
}

// More dry pages than the table holds, a dry page rewritten, the sweep stopped
TOP_TEST(review3_dry_overflow) {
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
  TableView table = table_after_flush(bench);
  std::vector<uint64_t> dry;
  for (uint64_t page = 0; page < small_pages; page++)
    if (table.entries.at(page).state == kNear) dry.push_back(page);
  unsigned once = 0, again = 0;
  for (uint64_t page : dry) {
    once += reads.count[page] == 1;
    again += reads.count[page] > 1;
  }
  uint32_t empty = read_counter(bench, MTC_CNT_EMPTY_RING);
  tb_note("review3_dry_overflow: %zu dry class-1 pages, %u compressed once, %u more often, EMPTY_RING %u, "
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
  tb_note("review3_dry_overflow: pages compressed once:%s", once_pages.c_str());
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
  table = table_after_flush(bench);
  const EntryFields& moved = table.entries.at(rewritten);
  tb_note("review3_dry_overflow: rewritten page %llu is %s in class %u", (unsigned long long)rewritten,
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
  table = table_after_flush(bench);
  for (uint64_t page : dry) {
    if (table.entries.at(page).state != kNear) continue;
    still_dry++;
    retried += reads.count[page] >= 1;
  }
  tb_note("review3_dry_overflow: after a restart of the sweep %u of %u dry pages were compressed again", retried,
          still_dry);
  TB_CHECK(retried == still_dry, "only %u of %u dry pages were tried after the sweep was restarted", retried,
           still_dry);

  quiesce(bench);
  auto counters = bench.read_counters();
  TB_CHECK(counters[MTC_CNT_JOB_TIMEOUT] == 0 && counters[MTC_CNT_ALLOC_FAULT] == 0, "JOB_TIMEOUT %u ALLOC_FAULT %u",
           counters[MTC_CNT_JOB_TIMEOUT], counters[MTC_CNT_ALLOC_FAULT]);
  expect_log(bench, "review3_dry_overflow", {});
  bench.near.on_ar = nullptr;
  bench.audit();
  read_back(bench, small_pages);
  bench.audit();
  print_stats(bench, "review3_dry_overflow");
}

// A class-1 slot freed while the one dry page of the class gets its empty answer
TOP_TEST(review3_dry_free_race) {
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
    TableView table = table_after_flush(bench);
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
    tb_note("review3_dry_free_race: round %u dry page %llu (frame %u, referenced %d)", round, (unsigned long long)dry,
            table.entries.at(dry).frame, int(table.entries.at(dry).referenced));
    uint32_t empty = read_counter(bench, MTC_CNT_EMPTY_RING);
    uint32_t demotions = read_counter(bench, MTC_CNT_DEMOTION);
    uint64_t wait_start = bench.cycle;
    while (reads.count[dry] == seen && bench.cycle - wait_start < limit) bench.run(100);
    if (reads.count[dry] == seen) {
      size_t frame_reads = reads.order.size() - reads_before;
      TableView now = table_after_flush(bench);
      auto counters = bench.read_counters();
      for (uint64_t page = 0; page < small_pages; page++)
        tb_note("review3_dry_free_race: page %llu is %s, referenced %d", (unsigned long long)page,
                state_name(now.entries.at(page).state), int(now.entries.at(page).referenced));

      // Stopping the sweep empties the table, which tells a table entry from a stalled hand
      unsigned before_restart = reads.count[dry];
      quiesce(bench);
      bench.enable(true, true);
      bench.run(limit);
      tb_note("review3_dry_free_race: after the sweep was stopped and restarted, page %llu was compressed %u times",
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
    tb_note("review3_dry_free_race: round %u promoted page %llu after %lld cycles, %s", round,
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
  tb_note("review3_dry_free_race: %u of %u freed class-1 slots taken by the dry page; empty answer minus "
          "promotion return per round:%s",
          refilled, rounds, text.c_str());
  quiesce(bench);
  auto counters = bench.read_counters();
  TB_CHECK(counters[MTC_CNT_JOB_TIMEOUT] == 0 && counters[MTC_CNT_ALLOC_FAULT] == 0, "JOB_TIMEOUT %u ALLOC_FAULT %u",
           counters[MTC_CNT_JOB_TIMEOUT], counters[MTC_CNT_ALLOC_FAULT]);
  expect_log(bench, "review3_dry_free_race", {});
  bench.near.on_ar = nullptr;
  bench.audit();
  read_back(bench, small_pages);
  bench.audit();
  print_stats(bench, "review3_dry_free_race");
}
