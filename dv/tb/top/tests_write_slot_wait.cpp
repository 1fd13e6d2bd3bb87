// Writes that wait for write slots behind a full-page burst while no frame is free
#include <algorithm>

#include "mtc_regs.h"
#include "races.h"

namespace {

constexpr uint64_t kFirstNear = 10;
constexpr unsigned kNearPages = 16;
constexpr uint64_t kFirstFar = 100;
constexpr unsigned kFarPages = 8;

struct SlotWrite {
  std::string name;
  HostTxnPtr txn;
  uint64_t issued = 0;
  uint64_t waited(uint64_t now) const { return (txn->done ? txn->done_cycle : now) - issued; }
};

struct SlotWaitRun {
  std::vector<PreloadedFar> far;
  std::vector<SlotWrite> writes;  // A, then B, then the later one-line writes
  uint32_t write_wait = 0;
  SlotWrite& first() { return writes[0]; }
};

// Sixteen frames, all held by the NEAR pages 10 to 25, eight FAR pages of text from 100 on and ZERO elsewhere.
// The sweep runs flat out but demotes nothing while LOW_WATERMARK is 0. The sweep peeks a page about every
// 14 cycles here, so we keep PAGE_COUNT at 256 to bring the hand back to the NEAR pages within a few thousand
// cycles.
void start_without_frames(Bench& bench, SlotWaitRun& run) {
  Layout& layout = bench.model.layout;
  layout.page_count = 256;
  layout.frame_count = kNearPages;
  bench.clear_table();
  auto text = compressible_of_class(PageClass::Python, kNearPages + kFarPages);
  for (unsigned i = 0; i < kNearPages; i++) bench.preload_near(kFirstNear + i, text[i]);
  for (unsigned i = 0; i < kFarPages; i++) run.far.push_back(bench.preload_far(kFirstFar + i, text[kNearPages + i]));

  start_frames_in_use(bench);
  open_sweep(bench, true);

  // Every AW goes out while B's beats are held up, as the host sends AWs without waiting for W
  bench.host.config.max_w_ahead = 32;
  run.write_wait = bench.apb_read(MTC_WRITE_WAIT_TIMEOUT);
  TB_CHECK(run.write_wait == MTC_WRITE_WAIT_TIMEOUT_RESET, "WRITE_WAIT_TIMEOUT %#x, reset value expected",
           run.write_wait);
  // The writes' own bounds report a stall, with the cycles and counters that explain it
  bench.watchdog_cycles = 2 * uint64_t(run.write_wait);
}

SlotWrite issue(Bench& bench, const std::string& name, uint8_t id, uint64_t page, unsigned first_line,
                unsigned lines) {
  SlotWrite write{name, line_write(bench.rng, id, page, first_line, lines), bench.cycle};
  // Responses are checked by the test, next to the cycles and counters that explain them
  bench.model.page(page).write_may_fail = true;
  bench.host.push(write.txn);
  return write;
}

// A to line 5 of page 100 at cycle 0, B over all of page 101 at cycle 400, then one one-line write a
// cycle to each later page, and demotions start about 1,000 cycles after that
void run_slot_wait(Bench& bench, SlotWaitRun& run, const std::vector<uint64_t>& later_pages) {
  run.writes.push_back(issue(bench, "A", 0, kFirstFar, 5, 1));
  bench.run(400);
  TB_CHECK(run.first().txn->accepted && run.first().txn->beats_sent == 1,
           "A not accepted with its W beat after 400 cycles (%u beats taken)", run.first().txn->beats_sent);

  run.writes.push_back(issue(bench, "B", 1, kFirstFar + 1, 0, 64));
  for (unsigned i = 0; i < later_pages.size(); i++) {
    bench.step();
    uint64_t page = later_pages[i];
    run.writes.push_back(issue(bench, "page " + std::to_string(page), uint8_t(2 + i), page, bench.rng.below(64), 1));
  }

  bench.run(1000);
  bench.apb_write(MTC_LOW_WATERMARK, 2);
}

// Steps until every write has answered or one has waited past bound
void wait_for_writes(Bench& bench, SlotWaitRun& run, uint64_t bound, const char* name) {
  auto settled = [&] {
    bool all_done = true;
    for (auto& write : run.writes) {
      if (!write.txn->done && write.waited(bench.cycle) > bound) return true;
      all_done &= write.txn->done;
    }
    return all_done;
  };
  bench.run_until(settled, bound + 1000, name);

  std::string text;
  for (auto& write : run.writes) {
    char item[96];
    if (write.txn->done)
      snprintf(item, sizeof item, " %s %s after %llu,", write.name.c_str(),
               write.txn->bresp == kOkay ? "OKAY" : "SLVERR", (unsigned long long)write.waited(bench.cycle));
    else
      snprintf(item, sizeof item, " %s open for %llu,", write.name.c_str(),
               (unsigned long long)write.waited(bench.cycle));
    text += item;
  }
  tb_note("%s: cycles from AW to B:%s", name, text.c_str());
  tb_note("%s: DEMOTION %u ABORT %u CAPACITY %u, FREE_FRAMES %u", name, read_counter(bench, MTC_CNT_DEMOTION),
          read_counter(bench, MTC_CNT_ABORT), read_counter(bench, MTC_CNT_CAPACITY),
          bench.apb_read(MTC_FREE_FRAMES));
}

void check_okay(Bench& bench, const SlotWrite& write, const char* name) {
  TB_CHECK(write.txn->done, "%s: write %s not answered after %llu cycles", name, write.name.c_str(),
           (unsigned long long)write.waited(bench.cycle));
  TB_CHECK(write.txn->bresp == kOkay, "%s: write %s answered %u with a healthy memory", name, write.name.c_str(),
           write.txn->bresp);
}

void check_within(Bench& bench, const SlotWrite& write, uint64_t bound, const char* name) {
  TB_CHECK(write.waited(bench.cycle) <= bound, "%s: write %s took %llu cycles, bound %llu", name, write.name.c_str(),
           (unsigned long long)write.waited(bench.cycle), (unsigned long long)bound);
}

// Counters, log, then every page written and every page that was NEAR read back in full and audited
void check_after(Bench& bench, SlotWaitRun& run, const char* name) {
  TB_CHECK(read_counter(bench, MTC_CNT_CAPACITY) == 0, "%s: CAPACITY %u", name,
           read_counter(bench, MTC_CNT_CAPACITY));
  TB_CHECK(read_counter(bench, MTC_CNT_DEMOTION) > 0, "%s: no demotion committed", name);
  expect_clean_log(bench, name);

  quiesce(bench);
  std::vector<uint64_t> pages;
  for (auto& write : run.writes) pages.push_back(write.txn->page());
  for (unsigned i = 0; i < kNearPages; i++) pages.push_back(kFirstNear + i);
  std::sort(pages.begin(), pages.end());
  pages.erase(std::unique(pages.begin(), pages.end()), pages.end());
  for (uint64_t page : pages) bench.host.push(line_read(uint8_t(page & 15), page, 0, 64));
  bench.drain(200000);
  print_stats(bench, name);
  bench.audit();
}

// A write to a FAR or ZERO page must complete well within WRITE_WAIT_TIMEOUT, which gives no figure, so we take
// half of it. With the later writes held back until B's beats were in, the slowest write here took about 15,000
// cycles, while a write held up by aborted demotions waits out the whole timeout.
uint64_t write_bound(const SlotWaitRun& run) { return run.write_wait / 2; }

}  // namespace

// The later writes go to the NEAR pages that the demotions need. They must not look their pages up, and so
// abort those demotions, before their W beats can start behind B.
TOP_TEST(write_slots_behind_frame_wait) {
  const char* name = "write_slots_behind_frame_wait";
  SlotWaitRun run;
  start_without_frames(bench, run);
  std::vector<uint64_t> later;
  for (unsigned i = 0; i < kNearPages; i++) later.push_back(kFirstNear + i);
  run_slot_wait(bench, run, later);

  wait_for_writes(bench, run, write_bound(run), name);
  for (auto& write : run.writes) {
    check_okay(bench, write, name);
    check_within(bench, write, write_bound(run), name);
  }
  check_after(bench, run, name);
}

// The later writes go to FAR and ZERO pages, so each needs a frame once it looks its page up. Until B's beats
// can start, A is the only write waiting for a frame, so the first frame freed goes to A. A's promotion of
// page 100 is then the first demand job, and its stream read comes before any other demand traffic. With no
// host reads and no background promotions, demand traffic belongs to write promotions and zero fills only.
TOP_TEST(write_slots_far_later_writes) {
  const char* name = "write_slots_far_later_writes";
  SlotWaitRun run;
  start_without_frames(bench, run);
  PortMonitor ports;
  ports.attach(bench);
  std::vector<uint64_t> later;
  for (unsigned i = 0; i < 16; i++) later.push_back(i < 12 && i % 2 ? kFirstFar + 2 + i / 2 : 200 + i);
  run_slot_wait(bench, run, later);

  wait_for_writes(bench, run, 2 * uint64_t(run.write_wait), name);
  SlotWrite& first = run.first();
  check_okay(bench, first, name);

  // First demand far read, and the demand frame writes ahead of it
  const PortBurst* first_read = nullptr;
  uint64_t frame_bytes = 0;
  for (auto& burst : ports.bursts) {
    if (!burst.migration() || burst.background()) continue;
    if (burst.far && !burst.write) {
      first_read = &burst;
      break;
    }
    if (burst.frame_write()) frame_bytes += burst.bytes;
  }
  TB_CHECK(first_read, "%s: no demand job read the far tier", name);
  uint64_t stream_low = uint64_t(run.far[0].sector) * kSectorBytes;
  uint64_t stream_high = stream_low + uint64_t(run.far[0].size_class) * kSectorBytes;
  tb_note("%s: first demand far read at %#llx (page 100's stream at %#llx to %#llx) %llu cycles after A's AW, "
          "A answered after %llu, %llu bytes of demand frame writes ahead of that read",
          name, (unsigned long long)first_read->addr, (unsigned long long)stream_low, (unsigned long long)stream_high,
          (unsigned long long)(first_read->cycle - first.issued), (unsigned long long)first.waited(bench.cycle),
          (unsigned long long)frame_bytes);
  TB_CHECK(first_read->addr >= stream_low && first_read->addr < stream_high,
           "%s: the first demand far read is not of page 100, so a write behind B got a frame before A", name);
  TB_CHECK(frame_bytes == 0, "%s: a zero fill wrote its frame before A's promotion started", name);

  check_within(bench, first, write_bound(run), name);
  for (auto& write : run.writes) check_okay(bench, write, name);
  check_after(bench, run, name);
}
