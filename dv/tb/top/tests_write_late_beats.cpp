// Writes whose W beats the host holds back until an earlier write that waits for a frame has its B
#include <algorithm>

#include "mtc_regs.h"
#include "races.h"

namespace {

struct LateBeatsRun {
  uint32_t write_wait = 0;
  uint32_t job_timeout = 0;
  std::vector<uint64_t> pages;  // read back at the end
};

// Demotions wait for LOW_WATERMARK, background promotions never run, and the cap never holds a job back
void program_policy(Bench& bench, LateBeatsRun& run, bool migrate) {
  start_frames_in_use(bench);
  open_sweep(bench, migrate);

  run.write_wait = bench.apb_read(MTC_WRITE_WAIT_TIMEOUT);
  run.job_timeout = bench.apb_read(MTC_JOB_TIMEOUT);
  TB_CHECK(run.write_wait == MTC_WRITE_WAIT_TIMEOUT_RESET && run.job_timeout == MTC_JOB_TIMEOUT_RESET,
           "WRITE_WAIT_TIMEOUT %#x and JOB_TIMEOUT %#x, reset values expected", run.write_wait, run.job_timeout);
  bench.watchdog_cycles = 2 * uint64_t(run.write_wait);
}

// A one-line write with its beat sent, which no free frame lets complete
HostTxnPtr waiting_write(Bench& bench, uint8_t id, uint64_t page, unsigned line, uint64_t settle, const char* name) {
  auto write = line_write(bench.rng, id, page, line, 1);
  bench.model.page(page).write_may_fail = true;
  bench.host.push(write);
  bench.run_until([&] { return write->beats_sent == 1; }, 2000, "the W beat of the first write");
  bench.run(settle);
  TB_CHECK(!write->done, "%s: write to page %llu answered %u with no free frame", name, (unsigned long long)page,
           write->bresp);
  return write;
}

// A one-line write whose AW goes out while W stays withheld
HostTxnPtr held_write(Bench& bench, uint8_t id, uint64_t page, unsigned line, const char* name) {
  auto write = line_write(bench.rng, id, page, line, 1);
  bench.model.page(page).write_may_fail = true;
  bench.host.config.withhold_w = true;
  bench.host.push(write);
  bench.run_until([&] { return write->accepted; }, 2000, "the AW of the held write");
  bench.run(300);
  TB_CHECK(write->beats_sent == 0 && !write->done, "%s: held write to page %llu sent %u beats or answered", name,
           (unsigned long long)page, write->beats_sent);
  return write;
}

// Steps until the write answers or bound cycles have passed since from
void wait_for(Bench& bench, const HostTxnPtr& write, uint64_t from, uint64_t bound) {
  while (!write->done && bench.cycle - from <= bound) bench.step();
}

uint64_t since(const HostTxnPtr& write, uint64_t from, uint64_t now) {
  return (write->done ? write->done_cycle : now) - from;
}

void note_counters(Bench& bench, const char* name, const char* when) {
  tb_note("%s: %s DEMOTION %u INCOMPRESSIBLE %u ABORT %u PROMOTION %u CAPACITY %u JOB_TIMEOUT %u, FREE_FRAMES %u",
          name, when, read_counter(bench, MTC_CNT_DEMOTION), read_counter(bench, MTC_CNT_INCOMPRESSIBLE),
          read_counter(bench, MTC_CNT_ABORT), read_counter(bench, MTC_CNT_PROMOTION),
          read_counter(bench, MTC_CNT_CAPACITY), read_counter(bench, MTC_CNT_JOB_TIMEOUT),
          bench.apb_read(MTC_FREE_FRAMES));
}

void check_answer(Bench& bench, const HostTxnPtr& write, const char* write_name, uint64_t from, uint64_t bound,
                  const char* from_name, const char* name) {
  TB_CHECK(write->done, "%s: write %s not answered %llu cycles after %s", name, write_name,
           (unsigned long long)since(write, from, bench.cycle), from_name);
  TB_CHECK(write->bresp == kOkay, "%s: write %s answered %u with a healthy memory", name, write_name, write->bresp);
  TB_CHECK(write->done_cycle - from <= bound, "%s: write %s took %llu cycles after %s, bound %llu", name, write_name,
           (unsigned long long)(write->done_cycle - from), from_name, (unsigned long long)bound);
}

// Far reads of demand jobs, which here come from write promotions only
const PortBurst* first_demand_far_read(const PortMonitor& ports, uint64_t from) {
  for (auto& burst : ports.bursts)
    if (burst.cycle >= from && burst.far && !burst.write && !burst.background()) return &burst;
  return nullptr;
}

void finish(Bench& bench, LateBeatsRun& run, const char* name) {
  TB_CHECK(read_counter(bench, MTC_CNT_CAPACITY) == 0, "%s: CAPACITY %u", name,
           read_counter(bench, MTC_CNT_CAPACITY));
  expect_clean_log(bench, name);

  quiesce(bench);
  std::sort(run.pages.begin(), run.pages.end());
  run.pages.erase(std::unique(run.pages.begin(), run.pages.end()), run.pages.end());
  for (uint64_t page : run.pages) bench.host.push(line_read(uint8_t(page & 15), page, 0, 64));
  bench.drain(200000);
  print_stats(bench, name);
  bench.audit();
}

// Stops the demotions and fills every free frame with a one-line write to a ZERO page
void use_up_frames(Bench& bench, LateBeatsRun& run, uint64_t& next_zero, const char* name) {
  bench.apb_write(MTC_LOW_WATERMARK, 0);
  for (unsigned pass = 0; pass < 8; pass++) {
    bench.run(2000);
    if (bench.apb_read(MTC_STATUS) & MTC_STATUS_JOBS_BUSY) continue;
    uint32_t free = bench.apb_read(MTC_FREE_FRAMES);
    if (!free) return;
    for (uint32_t i = 0; i < free; i++) {
      TB_CHECK(next_zero < bench.model.layout.page_count, "%s: no ZERO page left to take a frame", name);
      bench.host.push(line_write(bench.rng, uint8_t(4 + i % 8), next_zero, 0, 1));
      run.pages.push_back(next_zero++);
    }
    bench.drain(uint64_t(run.write_wait));
  }
  tb_fail("%s: FREE_FRAMES still %u after the zero fills", name, bench.apb_read(MTC_FREE_FRAMES));
}

}  // namespace

// Sixteen frames, all held by the NEAR text pages 10 to 25, and PAGE_COUNT 256 so the hand comes round within a
// few thousand cycles. W1 to a FAR page has its beat in and waits for a frame. W2 to another FAR page has only
// its AW in, and the host sends its beat once W1 has its B. W2 is not looked up before its beat, so W1 is the
// only write waiting when the demotions start, and the first frame they free must go to W1.
//
// Which of two waiting writes a freed frame reaches first depends on when each retries, so each round sends
// W2's AW at another offset from W1's beat, spread over two RETRY_BACKSTOP periods. Between rounds, writes to
// ZERO pages take up the frames the demotions freed.
TOP_TEST(write_late_beats_frame) {
  const char* name = "write_late_beats_frame";
  constexpr uint64_t first_near = 10, first_far = 100;
  constexpr unsigned near_pages = 16;
  const unsigned rounds = unsigned(bench.args.num("rounds", 16));
  TB_CHECK(rounds >= 1 && rounds <= 25, "+rounds=%u, the FAR pages of 1 to 25 rounds fit below page 150", rounds);
  Layout& layout = bench.model.layout;
  layout.page_count = 256;
  layout.frame_count = near_pages;
  bench.clear_table();
  auto text = compressible_of_class(PageClass::Python, near_pages);
  auto far_text = far_contents(2 * rounds);
  LateBeatsRun run;
  for (unsigned i = 0; i < near_pages; i++) {
    bench.preload_near(first_near + i, text[i]);
    run.pages.push_back(first_near + i);
  }
  std::vector<PreloadedFar> far;
  for (unsigned i = 0; i < 2 * rounds; i++) {
    far.push_back(bench.preload_far(first_far + i, far_text[i]));
    run.pages.push_back(first_far + i);
  }

  // The sweep runs from the start but demotes nothing until LOW_WATERMARK is raised
  program_policy(bench, run, true);
  const uint32_t backstop = bench.apb_read(MTC_RETRY_BACKSTOP);
  PortMonitor ports;
  ports.attach(bench);

  // W1 needs the hand to reach a NEAR page (at most a turn of 256 peeks), a demotion and its own promotion, each
  // job bounded by JOB_TIMEOUT. That is under 12,000 cycles at the reset values, so a quarter of
  // WRITE_WAIT_TIMEOUT is a bound well clear of the timeout. W2 needs one more demotion.
  const uint64_t w1_bound = run.write_wait / 4;
  const uint64_t w2_bound = run.write_wait / 4;
  uint64_t next_zero = 150, slowest_w1 = 0, slowest_w2 = 0;
  for (unsigned round = 0; round < rounds; round++) {
    if (round) use_up_frames(bench, run, next_zero, name);
    const PreloadedFar& far_w1 = far[2 * round];
    const uint64_t offset = uint64_t(round) * 2 * backstop / rounds;
    auto w1 = waiting_write(bench, 0, far_w1.page, 5, offset, name);
    auto w2 = held_write(bench, 1, far[2 * round + 1].page, 9, name);
    const uint64_t sweep_start = bench.cycle;
    bench.apb_write(MTC_LOW_WATERMARK, 2);

    wait_for(bench, w1, sweep_start, w1_bound);
    const uint64_t released = bench.cycle;
    bench.host.config.withhold_w = false;
    if (w1->done) wait_for(bench, w2, released, w2_bound);
    tb_note("%s: round %u, W2's AW %llu cycles after W1's, W1 %s %llu cycles after the sweep start, W2 %s "
            "%llu cycles after its beat was released",
            name, round, (unsigned long long)(w2->accept_cycle - w1->accept_cycle), w1->done ? "answered" : "open",
            (unsigned long long)since(w1, sweep_start, bench.cycle), w2->done ? "answered" : "open",
            (unsigned long long)since(w2, released, bench.cycle));
    if (!w1->done || !w2->done) note_counters(bench, name, "with a write open,");

    // First demand job after the sweep start
    const PortBurst* first_read = first_demand_far_read(ports, sweep_start);
    TB_CHECK(first_read, "%s: round %u, no demand job read the far tier", name, round);
    uint64_t stream_low = uint64_t(far_w1.sector) * kSectorBytes;
    uint64_t stream_high = stream_low + uint64_t(far_w1.size_class) * kSectorBytes;
    TB_CHECK(first_read->addr >= stream_low && first_read->addr < stream_high,
             "%s: round %u, the first demand far read is at %#llx, not in page %llu's stream at %#llx to %#llx, so a "
             "write without its data got a frame before W1",
             name, round, (unsigned long long)first_read->addr, (unsigned long long)far_w1.page,
             (unsigned long long)stream_low, (unsigned long long)stream_high);

    check_answer(bench, w1, "W1", sweep_start, w1_bound, "the sweep start", name);
    check_answer(bench, w2, "W2", released, w2_bound, "its beat was released", name);
    slowest_w1 = std::max(slowest_w1, w1->done_cycle - sweep_start);
    slowest_w2 = std::max(slowest_w2, w2->done_cycle - released);
  }
  note_counters(bench, name, "after the rounds");
  tb_note("%s: slowest W1 %llu cycles after the sweep start (bound %llu), slowest W2 %llu after its release", name,
          (unsigned long long)slowest_w1, (unsigned long long)w1_bound, (unsigned long long)slowest_w2);
  TB_CHECK(read_counter(bench, MTC_CNT_DEMOTION) > 0, "%s: no demotion committed", name);
  finish(bench, run, name);
}

// Eight frames, held by NEAR page 20 (P, text) and seven random pages, which stay NEAR as incompressible, so
// only a demotion of P can free a frame. W1 to FAR page 40 waits for a frame. Wp to P has its AW in and its beat
// held until W1 has its B. The sweep starts at P. P's demotion must neither wait for Wp nor be aborted by it,
// or the frame W1 waits for is never freed. With +in_flight=1 Wp's AW is sent only once the demotion reads P's
// frame, so it arrives while P is locked and before the commit.
TOP_TEST(write_late_beats_demotion) {
  const char* name = "write_late_beats_demotion";
  constexpr uint64_t page_p = 20, page_w1 = 40;
  constexpr unsigned near_pages = 8;
  const bool in_flight = bench.args.num("in_flight", 0) != 0;
  Layout& layout = bench.model.layout;
  layout.page_count = 64;
  layout.frame_count = near_pages;
  bench.clear_table();
  auto text = compressible_of_class(PageClass::Python, 2);
  LateBeatsRun run;
  const uint64_t frame_p = layout.frame_addr(bench.preload_near(page_p, text[0]));
  for (unsigned i = 1; i < near_pages; i++) bench.preload_near(page_p + i, random_page(bench.rng));
  for (unsigned i = 0; i < near_pages; i++) run.pages.push_back(page_p + i);
  bench.preload_far(page_w1, text[1]);
  run.pages.push_back(page_w1);

  program_policy(bench, run, false);
  bench.apb_write(MTC_SWEEP_START, uint32_t(page_p));

  // P's demotion: its first frame read gives the job slot, and that slot's far writes hold P's stream
  HostTxnPtr wp;
  auto make_wp = [&] {
    wp = line_write(bench.rng, 1, page_p, 9, 1);
    bench.model.page(page_p).write_may_fail = true;
  };
  int demotion_slot = -1;
  uint64_t demotion_read = 0, stream_first = 0, stream_low = ~0ULL, stream_high = 0;
  bool stream_open = true;
  PortMonitor ports;
  ports.on_burst = [&](const PortBurst& burst) {
    if (demotion_slot < 0 && burst.frame_read() && burst.addr >= frame_p && burst.addr < frame_p + kPageBytes) {
      demotion_slot = int(burst.slot());
      demotion_read = burst.cycle;
      if (in_flight) bench.host.push(wp);
    }
    if (stream_open && demotion_slot >= 0 && burst.far && burst.write && burst.background() &&
        int(burst.slot()) == demotion_slot) {
      if (!stream_first) stream_first = burst.cycle;
      stream_low = std::min(stream_low, burst.addr);
      stream_high = std::max(stream_high, burst.addr + burst.bytes);
    }
  };
  ports.attach(bench);

  auto w1 = waiting_write(bench, 0, page_w1, 5, 400, name);
  if (in_flight) {
    make_wp();
    bench.host.config.withhold_w = true;
  } else {
    wp = held_write(bench, 1, page_p, 9, name);
  }

  // Restarting the sweep puts the hand on SWEEP_START
  bench.apb_write(MTC_LOW_WATERMARK, 2);
  bench.enable(true, false);
  bench.enable(true, true);
  const uint64_t sweep_start = bench.cycle;

  // W1 needs P's demotion and then its own promotion, each bounded by JOB_TIMEOUT, and P is the first page the
  // hand peeks. A demotion held by Wp gives up only after its own JOB_TIMEOUT, and nothing else frees a frame.
  const uint64_t w1_bound = 2 * uint64_t(run.job_timeout);
  wait_for(bench, w1, sweep_start, w1_bound);
  stream_open = false;
  const uint32_t abort_count = read_counter(bench, MTC_CNT_ABORT);
  const uint32_t demotions = read_counter(bench, MTC_CNT_DEMOTION);
  note_counters(bench, name, w1->done ? "at W1's B" : "W1 still open,");
  tb_note("%s: P's demotion read its frame %lld cycles after the sweep start on job slot %d and wrote its stream "
          "at %#llx to %#llx from %lld, Wp's AW at %lld, W1 %s after %llu (cycles from the sweep start, -1 for none)",
          name, demotion_slot < 0 ? -1LL : (long long)(demotion_read - sweep_start), demotion_slot,
          (unsigned long long)stream_low, (unsigned long long)stream_high,
          stream_first ? (long long)(stream_first - sweep_start) : -1LL,
          wp->accepted ? (long long)wp->accept_cycle - (long long)sweep_start : -1LL, w1->done ? "answered" : "open",
          (unsigned long long)since(w1, sweep_start, bench.cycle));

  TB_CHECK(abort_count == 0, "%s: ABORT %u while Wp's beat was held", name, abort_count);
  TB_CHECK(demotion_slot >= 0, "%s: no demotion read the frame of page %llu", name, (unsigned long long)page_p);
  TB_CHECK(wp->accepted && wp->beats_sent == 0, "%s: Wp %s with %u beats sent", name,
           wp->accepted ? "accepted" : "not accepted", wp->beats_sent);
  if (in_flight)
    TB_CHECK(!stream_first || wp->accept_cycle < stream_first,
             "%s: Wp's AW came after P's demotion started its far writes, so it did not meet the locked page", name);
  TB_CHECK(stream_first, "%s: P's demotion wrote no stream while Wp's beat was held", name);
  TB_CHECK(demotions > 0, "%s: DEMOTION %u while Wp's beat was held", name, demotions);
  check_answer(bench, w1, "W1", sweep_start, w1_bound, "the sweep start", name);

  // P is FAR now, so Wp's promotion must read the stream P's demotion wrote. Its frame comes from a demotion of
  // W1's page, the only other compressible one, which takes the hand a turn or two.
  const uint64_t released = bench.cycle;
  bench.host.config.withhold_w = false;
  const uint64_t wp_bound = run.write_wait / 2;
  wait_for(bench, wp, released, wp_bound);
  const PortBurst* first_read = first_demand_far_read(ports, released);
  tb_note("%s: Wp %s %llu cycles after its beat was released, first demand far read since at %#llx", name,
          wp->done ? "answered" : "open", (unsigned long long)since(wp, released, bench.cycle),
          first_read ? (unsigned long long)first_read->addr : 0ULL);
  check_answer(bench, wp, "Wp", released, wp_bound, "its beat was released", name);
  TB_CHECK(first_read && first_read->addr >= stream_low && first_read->addr < stream_high,
           "%s: Wp's write to page %llu started no demand far read of the stream its demotion wrote", name,
           (unsigned long long)page_p);
  finish(bench, run, name);
}
