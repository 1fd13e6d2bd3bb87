// Writes queued behind a write that waits for a frame, with no frame ever freed: every write of the queue
// must answer SLVERR about one WRITE_WAIT_TIMEOUT after its AW, so that step 2 of a planned reset ends about
// one WRITE_WAIT_TIMEOUT after step 1 however long the queue is
#include "mtc_regs.h"
#include "races.h"

namespace {

constexpr uint64_t kFirstNear = 10;
constexpr unsigned kNearPages = 16;
constexpr uint32_t kWriteWait = 4000;

struct QueuedWrite {
  std::string name;
  HostTxnPtr txn;
  uint64_t issued = 0;
};

struct QueueRun {
  std::vector<QueuedWrite> writes;
  uint64_t step1 = 0;
};

// 1,024 pages and 16 frames, held by the NEAR pages 10 to 25, every other page ZERO, brought up by RESTORE.
// The sweep runs flat out but demotes nothing, so no frame is ever freed.
void start_queue(Bench& bench) {
  Layout& layout = bench.model.layout;
  layout.page_count = 1024;
  layout.frame_count = kNearPages;
  bench.clear_table();
  for (unsigned i = 0; i < kNearPages; i++) bench.preload_near(kFirstNear + i, random_page(bench.rng));
  start_frames_in_use(bench);
  open_sweep(bench, false);
  bench.apb_write(MTC_WRITE_WAIT_TIMEOUT, kWriteWait);
  // W beats are offered as soon as their AW has been sent
  bench.host.config.max_w_ahead = 64;
  bench.watchdog_cycles = 4 * uint64_t(kWriteWait);
}

void issue(Bench& bench, QueueRun& run, const std::string& name, uint8_t id, uint64_t page, unsigned first_line,
           unsigned lines) {
  QueuedWrite write{name, line_write(bench.rng, id, page, first_line, lines), bench.cycle};
  // The responses are the test's own checks below
  bench.model.page(page).write_may_fail = true;
  bench.host.push(write.txn);
  run.writes.push_back(write);
}

// Clears ENABLE (step 1) at the given cycle of the test, waits for every write to answer (the first half of
// step 2), and checks each answer against one WRITE_WAIT_TIMEOUT from its AW and from step 1. The slack
// covers the lookup and the answer path. The writes of a queue take their W beats one after another, so each
// write may answer one cycle later for every W beat of the writes ahead of it.
void finish_queue(Bench& bench, QueueRun& run, uint64_t start, uint64_t step1_at, const char* name) {
  bench.run_until([&] { return bench.cycle >= start + step1_at; }, step1_at + 100, "step 1");
  bench.enable(false);
  run.step1 = bench.cycle;
  auto answered = [&] {
    for (auto& write : run.writes)
      if (!write.txn->done) return false;
    return true;
  };
  bench.run_until(answered, 3 * uint64_t(kWriteWait), name);

  std::string text;
  for (auto& write : run.writes) {
    char item[128];
    snprintf(item, sizeof item, " %s %s %llu after its AW and %lld after step 1,", write.name.c_str(),
             write.txn->bresp == kOkay ? "OKAY" : "SLVERR",
             (unsigned long long)(write.txn->done_cycle - write.issued),
             (long long)write.txn->done_cycle - (long long)run.step1);
    text += item;
  }
  tb_note("%s: WRITE_WAIT_TIMEOUT %u:%s", name, kWriteWait, text.c_str());

  uint64_t beats_ahead = 0;
  for (auto& write : run.writes) {
    uint64_t bound = kWriteWait + 500 + beats_ahead;
    beats_ahead += write.txn->len + 1;
    TB_CHECK(write.txn->bresp == kSlverr, "%s: write %s answered %u with no frame free", name, write.name.c_str(),
             write.txn->bresp);
    TB_CHECK(write.txn->done_cycle - write.issued <= bound, "%s: write %s answered %llu cycles after its AW, bound %llu",
             name, write.name.c_str(), (unsigned long long)(write.txn->done_cycle - write.issued),
             (unsigned long long)bound);
    TB_CHECK(write.txn->done_cycle <= run.step1 + bound,
             "%s: write %s answered %llu cycles after step 1, bound %llu", name, write.name.c_str(),
             (unsigned long long)(write.txn->done_cycle - run.step1), (unsigned long long)bound);
  }

  // The rest of step 2, then the table must be as before: every write timed out and changed nothing
  bench.run_until([&] { return !(bench.apb_read(MTC_STATUS) & MTC_STATUS_JOBS_BUSY); }, 20000,
                  "STATUS.JOBS_BUSY to clear");
  uint32_t capacity = read_counter(bench, MTC_CNT_CAPACITY);
  TB_CHECK(capacity == run.writes.size(), "%s: CAPACITY %u after %zu writes timed out", name, capacity,
           run.writes.size());
  TB_CHECK(bench.apb_read(MTC_FREE_FRAMES) == 0, "%s: FREE_FRAMES %u, no frame was to be freed", name,
           bench.apb_read(MTC_FREE_FRAMES));
  print_stats(bench, name);
  bench.audit();
}

}  // namespace

// A (one line of page 200) waits for a frame and keeps one of the write slots, so the W beats of B and C, each
// as many lines of pages 201 and 202 as there are write slots, wait for A to answer before they can start. Set
// +max_lines to the slot count of a reduced build (8 at the reduced sizes).
TOP_TEST(write_frame_wait_queue_slots) {
  const char* name = "write_frame_wait_queue_slots";
  const unsigned slots = unsigned(bench.args.num("max_lines", kLinesPerPage));
  start_queue(bench);
  QueueRun run;
  uint64_t start = bench.cycle;
  issue(bench, run, "A", 0x21, 200, 7, 1);
  bench.run(300);
  TB_CHECK(run.writes[0].txn->accepted && run.writes[0].txn->beats_sent == 1,
           "%s: A not accepted with its W beat after 300 cycles", name);
  issue(bench, run, "B", 0x22, 201, 0, slots);
  bench.run(100);
  issue(bench, run, "C", 0x23, 202, 0, slots);
  finish_queue(bench, run, start, 600, name);
}

// B writes the line that A writes, so it looks its page up only once A has answered
TOP_TEST(write_frame_wait_queue_overlap) {
  const char* name = "write_frame_wait_queue_overlap";
  start_queue(bench);
  QueueRun run;
  uint64_t start = bench.cycle;
  issue(bench, run, "A", 0x21, 200, 7, 1);
  bench.run(300);
  issue(bench, run, "B", 0x22, 200, 0, 8);
  bench.run(100);
  issue(bench, run, "C", 0x23, 200, 4, 4);
  finish_queue(bench, run, start, 600, name);
}

// The first 32 writes, each one line of its own ZERO page, take every write tracker and wait for a frame. The
// 33rd waits in the AW stage until one of them answers, and must not wait a whole timeout more after that.
TOP_TEST(write_frame_wait_queue_stage) {
  const char* name = "write_frame_wait_queue_stage";
  start_queue(bench);
  QueueRun run;
  bench.host.config.max_writes = 64;
  uint64_t start = bench.cycle;
  for (unsigned i = 0; i < 33; i++) {
    issue(bench, run, "page " + std::to_string(200 + i), uint8_t(0x21 + i), 200 + i, i % 64, 1);
    bench.run(10);
  }
  finish_queue(bench, run, start, 600, name);
}
