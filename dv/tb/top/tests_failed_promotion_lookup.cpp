// Demand promotions whose frame write fails, and what follows on their page
#include "mtc_regs.h"
#include "races.h"

namespace {

constexpr unsigned kSets = 1024;

bool frame_write_id(uint8_t id) { return (id >> 6) == 3 && ((id >> 4) & 3) == 0; }

struct Trial {
  uint64_t page = 0;
  PreloadedFar stored;
  bool write = false;
  unsigned backstop = 1;
  unsigned fail_at = 1;  // which frame write burst of the job answers SLVERR
  HostTxnPtr txn;
  unsigned frame_writes = 0;
  bool injected = false;
  unsigned stream_reads = 0;  // far bursts that start at the first sector of the stream
  unsigned late_frame_writes = 0;  // frame writes issued after the host got its answer
  uint64_t answered = 0;
  uint64_t second_stream_read = 0;
};

}  // namespace

// A 64-line write to a FAR page whose promotion fails a frame write answers SLVERR, and nothing may start
// a second promotion of the page for it: one far read of the stream, no frame write after the answer, one
// NEAR_SLVERR report, and the page FAR with its old stream. Reads whose promotion fails are mixed in, with
// the same checks apart from the response. One-line requests to NEAR pages of the same and other cache sets
// keep the metadata pipeline and the trackers busy, so a lookup can be in flight across the unlock.
TOP_TEST(failed_promotion_no_replay) {
  Layout& layout = bench.model.layout;
  layout.page_count = 4096;
  layout.frame_count = 512;
  const unsigned trials = unsigned(bench.args.num("trials", 48));
  TB_CHECK(trials <= 100, "at most 100 trials fit the frames");
  bench.clear_table();

  // Three NEAR pages in the set of every victim, and a pool in other sets
  std::vector<uint64_t> busy_pages;
  for (unsigned set = 0; set < trials; set++)
    for (uint64_t way : {0, 2, 3}) {
      bench.preload_near(way * kSets + set, random_page(bench.rng));
      busy_pages.push_back(way * kSets + set);
    }
  std::vector<uint64_t> pool;
  for (uint64_t page = 3 * kSets + 500; page < 3 * kSets + 532; page++) {
    bench.preload_near(page, random_page(bench.rng));
    pool.push_back(page);
  }

  std::vector<Trial> runs(trials);
  auto contents = far_contents(trials);
  for (unsigned t = 0; t < trials; t++) {
    Trial& trial = runs[t];
    trial.page = kSets + t;
    trial.stored = bench.preload_far(trial.page, contents[t]);
    trial.write = t % 4 != 3;
    trial.backstop = 1 + t % 3;
    trial.fail_at = 1 + (t / 4) % 3;
    bench.model.page(trial.page).job_may_fail = true;
  }

  fixed_latency(bench.near, 30);
  fixed_latency(bench.far, 30);
  bench.start(false);
  full_speed_host(bench);

  // Port watch for the trial running
  Trial* current = nullptr;
  bench.near.on_write_burst = [&](uint8_t id, uint64_t, unsigned, const std::vector<std::vector<uint8_t>>&,
                                  unsigned& resp, bool& land) {
    if (!current || !frame_write_id(id)) return;
    current->frame_writes++;
    if (current->answered) current->late_frame_writes++;
    if (current->frame_writes == current->fail_at && !current->injected) {
      current->injected = true;
      resp = kSlverr;
      land = false;
    }
  };
  bench.far.on_ar = [&](uint8_t, uint64_t addr, unsigned) {
    if (!current) return;
    // A stream that crosses 4 KiB is read in two bursts, so only the first one counts
    if (addr != uint64_t(current->stored.sector) * kSectorBytes) return;
    current->stream_reads++;
    if (current->stream_reads == 2) current->second_stream_read = bench.cycle;
  };

  std::vector<HostTxnPtr> busy;
  auto keep_busy = [&](const Trial& trial) {
    unsigned open = 0;
    for (auto& txn : busy) open += !txn->done;
    while (open < 24) {
      uint64_t page = bench.rng.chance(50) ? busy_pages[3 * (trial.page % kSets) + bench.rng.below(3)]
                                           : pool[bench.rng.below(unsigned(pool.size()))];
      uint8_t id = uint8_t(16 + bench.rng.below(32));
      unsigned line = bench.rng.below(64);
      auto txn = bench.rng.chance(40) ? line_write(bench.rng, id, page, line, 1) : line_read(id, page, line, 1);
      bench.host.push(txn);
      busy.push_back(txn);
      open++;
    }
  };

  unsigned replayed = 0;
  for (unsigned t = 0; t < trials; t++) {
    Trial& trial = runs[t];
    bench.apb_write(MTC_RETRY_BACKSTOP, trial.backstop);
    current = &trial;

    // Victim request in the middle of the traffic
    for (unsigned i = 0; i < 200; i++) {
      keep_busy(trial);
      bench.step();
    }
    trial.txn = trial.write ? line_write(bench.rng, 3, trial.page, 0, 64) : line_read(3, trial.page, 0, 64);
    bench.host.push(trial.txn);
    bench.run_until(
        [&] {
          keep_busy(trial);
          return trial.txn->done;
        },
        100000, "the answer to the request whose promotion failed");
    trial.answered = bench.cycle;

    // Long enough for a second promotion to read its stream and write its frame
    for (unsigned i = 0; i < 4000; i++) {
      keep_busy(trial);
      bench.step();
    }
    bench.drain(100000);
    busy.clear();

    unsigned near_reports = 0, retired = 0;
    for (auto& entry : bench.pop_log()) {
      if (entry.code == MTC_ERR_NEAR_SLVERR && entry.source == MTC_SRC_MIGRATE && entry.page == trial.page &&
          !entry.quarantined)
        near_reports++;
      else if (entry.code == MTC_ERR_RETIRED)
        retired++;
      else
        tb_fail("trial %u: log entry with code %u source %u for page %#llx", t, entry.code, entry.source,
                (unsigned long long)entry.page);
    }
    current = nullptr;

    tb_note("trial %2u: %s of page %#llx, backstop %u, frame write %u of %u failed, answer %s, stream reads %u, "
            "frame writes after the answer %u, NEAR_SLVERR %u, RETIRED %u",
            t, trial.write ? "write" : "read ", (unsigned long long)trial.page, trial.backstop, trial.fail_at,
            trial.frame_writes, trial.write ? (trial.txn->bresp == kSlverr ? "SLVERR" : "not SLVERR")
                                            : (trial.txn->poisoned_beats() ? "poisoned beats" : "all beats OKAY"),
            trial.stream_reads, trial.late_frame_writes, near_reports, retired);
    TB_CHECK(trial.injected, "trial %u: the promotion of page %#llx issued %u frame writes, fewer than %u", t,
             (unsigned long long)trial.page, trial.frame_writes, trial.fail_at);
    if (trial.write)
      TB_CHECK(trial.txn->bresp == kSlverr, "trial %u: write to page %#llx answered %u after its promotion failed", t,
               (unsigned long long)trial.page, trial.txn->bresp);
    TB_CHECK(retired == 1, "trial %u: %u RETIRED reports for one failed frame write", t, retired);
    bool again = trial.stream_reads != 1 || trial.late_frame_writes != 0 || near_reports != 1;
    if (again) {
      replayed++;
      tb_note("trial %2u: page %#llx promoted again with no request on it, second stream read %lld cycles after "
              "the answer",
              t, (unsigned long long)trial.page,
              trial.second_stream_read ? (long long)trial.second_stream_read - (long long)trial.answered : 0LL);
    }
  }

  // The table after a flush: every victim still FAR with the stream it had
  uint32_t status = bench.command(MTC_OP_FLUSH);
  TB_CHECK(!(status & MTC_CMD_STATUS_ERROR), "FLUSH ended with an error (CMD_STATUS %#x)", status);
  unsigned moved = 0;
  for (unsigned t = 0; t < trials; t++) {
    SecdedResult decoded = secded_decode(bench.read_raw_entry(runs[t].page));
    EntryFields fields = unpack_fields(decoded.corrected);
    bool kept = decoded.kind == SecdedResult::kClean && fields.state == kFar &&
                fields.sector == runs[t].stored.sector && fields.crc == runs[t].stored.crc;
    if (!kept) {
      moved++;
      tb_note("trial %2u: page %#llx is %s after its failed promotion", t, (unsigned long long)runs[t].page,
              state_name(fields.state));
    }
  }
  uint32_t promotions = read_counter(bench, MTC_CNT_PROMOTION);
  tb_note("failed_promotion_no_replay: %u of %u trials promoted the page again, %u pages left the FAR state, "
          "PROMOTION %u",
          replayed, trials, moved, promotions);
  TB_CHECK(replayed == 0 && moved == 0 && promotions == 0,
           "%u of %u pages were promoted again after their promotion failed (%u not FAR, PROMOTION %u)", replayed,
           trials, moved, promotions);
  print_stats(bench, "failed_promotion_no_replay");
  bench.audit(false);
}
