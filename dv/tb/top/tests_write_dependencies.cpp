#include <algorithm>
#include <deque>
#include <map>

#include "Vmtc_top.h"
#include "mtc_regs.h"
#include "races.h"

namespace {

enum Source : unsigned { kMetadata = 0, kHost = 1, kAllocator = 2, kMigration = 3 };

// Write channel of one memory port as seen at the pins. Far writes all count as migration.
struct WriteChannel {
  const char* name = "";
  bool near = true;
  uint64_t aw[4] = {}, b[4] = {}, beats_done[4] = {};
  uint64_t aws = 0, bursts = 0, w_beats = 0, w_ahead = 0;
  std::map<unsigned, std::deque<unsigned>> beats_by_id;  // bursts awaiting their B

  bool aw_waiting = false, w_seen = false;
  uint64_t aw_since = 0, last_busy = 0;
  unsigned aw_id = 0;

  unsigned source(unsigned id) const { return near ? id >> 6 : kMigration; }

  void sample(uint64_t cycle, bool awvalid, bool awready, unsigned awid, unsigned awlen, bool wvalid, bool wready,
              bool wlast, bool bvalid, bool bready, unsigned bid) {
    if (awvalid && !aw_waiting) {
      aw_waiting = true;
      w_seen = false;
      aw_since = cycle;
      aw_id = awid;
    }
    if (aw_waiting && wvalid) w_seen = true;
    if (awvalid || wvalid) last_busy = cycle;
    if (awvalid && awready) {
      aw[source(awid)]++;
      aws++;
      beats_by_id[awid].push_back(awlen + 1);
      aw_waiting = false;
    }
    if (wvalid && wready) {
      w_beats++;
      if (aws <= bursts) w_ahead++;
      bursts += wlast;
    }
    if (bvalid && bready) {
      auto& waiting = beats_by_id[bid];
      TB_CHECK(!waiting.empty(), "%s B with ID %#x and no AW of that ID open", name, bid);
      beats_done[source(bid)] += waiting.front();
      b[source(bid)]++;
      waiting.pop_front();
    }
  }

  uint64_t responses() const { return b[0] + b[1] + b[2] + b[3]; }

  std::string describe(uint64_t now) const {
    char text[240];
    if (aw_waiting)
      snprintf(text, sizeof text, "%s AW ID %#x valid for %llu cycles since cycle %llu with WVALID %s, ", name, aw_id,
               (unsigned long long)(now - aw_since), (unsigned long long)aw_since,
               w_seen ? "high at times" : "low throughout");
    else
      snprintf(text, sizeof text, "no %s AW waiting, ", name);
    std::string line = text;
    snprintf(text, sizeof text, "%llu AWs, %llu W beats (%llu ahead of their AW), %llu B taken",
             (unsigned long long)aws, (unsigned long long)w_beats, (unsigned long long)w_ahead,
             (unsigned long long)responses());
    return line + text;
  }
};

struct WriteWatch {
  WriteChannel near, far;

  void attach(Bench& bench) {
    near.name = "near";
    far.name = "far";
    far.near = false;
    bench.on_cycle = [this, &bench] {
      Vmtc_top* t = bench.top;
      near.sample(bench.cycle, t->near_awvalid_o, t->near_awready_i, t->near_awid_o, t->near_awlen_o,
                  t->near_wvalid_o, t->near_wready_i, t->near_wlast_o, t->near_bvalid_i, t->near_bready_o,
                  t->near_bid_i);
      far.sample(bench.cycle, t->far_awvalid_o, t->far_awready_i, t->far_awid_o, t->far_awlen_o, t->far_wvalid_o,
                 t->far_wready_i, t->far_wlast_o, t->far_bvalid_i, t->far_bready_o, t->far_bid_i);
    };
  }

  std::string describe(uint64_t now) const { return near.describe(now) + "; " + far.describe(now); }
};

const char* policy_name(WritePolicy policy) {
  switch (policy) {
    case WritePolicy::kAwAfterW: return "aw_after_w";
    case WritePolicy::kDataFirst: return "data_first";
    default: return "aw_first";
  }
}

// +write_policy=aw_first or ready_always runs the same steps against a memory that never waits on WVALID, as a
// check of the steps and their bounds
void apply_policy(Bench& bench, MemModel& memory, WritePolicy policy) {
  std::string forced = bench.args.str("write_policy", "");
  if (forced == "aw_first" || forced == "ready_always") {
    policy = WritePolicy::kAwFirst;
    memory.config.write_ready_always = forced == "ready_always";
  } else if (forced == "aw_after_w") {
    policy = WritePolicy::kAwAfterW;
  } else if (forced == "data_first") {
    policy = WritePolicy::kDataFirst;
  } else {
    TB_CHECK(forced.empty(), "unknown +write_policy=%s", forced.c_str());
  }
  memory.config.write_policy = policy;
}

void wait_for(Bench& bench, const WriteWatch& watch, const char* what, uint64_t bound,
              const std::function<bool()>& done) {
  uint64_t start = bench.cycle;
  while (!done()) {
    if (bench.cycle - start > bound)
      tb_fail("%s not done within %llu cycles: %s", what, (unsigned long long)bound,
              watch.describe(bench.cycle).c_str());
    bench.step();
  }
  tb_note("%s done in %llu cycles (bound %llu)", what, (unsigned long long)(bench.cycle - start),
          (unsigned long long)bound);
}

// A memory round trip with a few cycles of issue and handshake on top
uint64_t round_trip(const MemModel& memory) { return memory.config.latency_max + 16; }

void expect_no_held_beats(Bench& bench, const char* name) {
  TB_CHECK(bench.near.held_beats() == 0 && bench.far.held_beats() == 0,
           "%s: %zu near and %zu far W beats never found their AW", name, bench.near.held_beats(),
           bench.far.held_beats());
}

void print_channel(const char* name, const WriteChannel& channel) {
  tb_note("%s: %s AW by source %llu %llu %llu %llu, %llu of %llu W beats ahead of their AW", name, channel.name,
          (unsigned long long)channel.aw[0], (unsigned long long)channel.aw[1], (unsigned long long)channel.aw[2],
          (unsigned long long)channel.aw[3], (unsigned long long)channel.w_ahead,
          (unsigned long long)channel.w_beats);
}

// Cold start against a near memory that raises AWREADY only after it has seen AWVALID and WVALID together. INIT
// must end, and the table must read as zero entries behind it.
void init_table(Bench& bench, WritePolicy policy) {
  Layout& l = bench.model.layout;
  l.page_count = bench.args.num("pages", 1024);
  l.table_base = 0x10000;
  fixed_latency(bench.near, 40);
  apply_policy(bench, bench.near, policy);

  // Pattern over the table and over the line past it, which INIT must leave alone
  const uint64_t table_bytes = 16 * l.page_count;
  for (uint64_t addr = l.table_base; addr < l.table_base + table_bytes + 64; addr++) {
    uint8_t byte = uint8_t(0xa0 | (addr & 0x1f));
    bench.near.poke(addr, &byte, 1);
  }

  WriteWatch watch;
  watch.attach(bench);
  bench.reset();
  bench.run(2);
  bench.program_layout();
  bench.reserve_bitmap();

  // INIT writes 16 bytes a page, so 256 lines for 1,024 pages. Even a design that sends one line at a time and
  // waits for its B spends per line the memory latency, two cycles of AW handshake under this policy and a few
  // cycles of issue, so we allow latency + 16 a line and 400 cycles for the command and the polling.
  const uint64_t lines = (table_bytes + 63) / 64;
  const uint64_t bound = lines * round_trip(bench.near) + 400;
  bench.apb_write(MTC_CMD, MTC_OP_INIT);
  uint64_t start = bench.cycle;
  uint32_t status = 0;
  for (;;) {
    status = bench.apb_read(MTC_CMD_STATUS);
    if (!(status & MTC_CMD_STATUS_BUSY) && (status & MTC_CMD_STATUS_DONE)) break;
    if (bench.cycle - start > bound)
      tb_fail("INIT of %llu pages still busy after %llu cycles (CMD_STATUS %#x): %s",
              (unsigned long long)l.page_count, (unsigned long long)bound, status,
              watch.describe(bench.cycle).c_str());
    bench.run(8);
  }
  tb_note("INIT of %llu pages ended after %llu cycles (bound %llu), %llu near AWs", (unsigned long long)l.page_count,
          (unsigned long long)(bench.cycle - start), (unsigned long long)bound,
          (unsigned long long)watch.near.aws);
  TB_CHECK(!(status & MTC_CMD_STATUS_ERROR), "INIT ended with an error (CMD_STATUS %#x)", status);
  TB_CHECK(((status & MTC_CMD_STATUS_OP_MASK) >> MTC_CMD_STATUS_OP_SHIFT) == MTC_OP_INIT,
           "CMD_STATUS %#x does not report INIT", status);
  TB_CHECK(watch.near.aw[kMetadata] > 0 && watch.near.b[kMetadata] == watch.near.aw[kMetadata],
           "INIT: %llu metadata AWs and %llu B", (unsigned long long)watch.near.aw[kMetadata],
           (unsigned long long)watch.near.b[kMetadata]);

  // Every entry zero, the line past the table as it was
  uint64_t wrong = 0, first_wrong = 0;
  for (uint64_t addr = l.table_base; addr < l.table_base + table_bytes + 64; addr++) {
    uint8_t byte = 0;
    bench.near.peek(addr, &byte, 1);
    uint8_t expected = addr < l.table_base + table_bytes ? 0 : uint8_t(0xa0 | (addr & 0x1f));
    if (byte == expected) continue;
    if (!wrong) first_wrong = addr;
    wrong++;
  }
  TB_CHECK(!wrong, "INIT left %llu bytes wrong in and past the table, first at %#llx", (unsigned long long)wrong,
           (unsigned long long)first_wrong);

  // The pages work as ZERO pages: reads of the first, middle and last, then a write that fills a frame
  bench.enable(true);
  const uint64_t last = l.page_count - 1;
  unsigned max_lines = unsigned(bench.args.num("max_lines", 64));
  bench.host.push(line_read(1, 0, 0, max_lines));
  bench.host.push(line_read(2, l.page_count / 2, 64 - max_lines, max_lines));
  bench.host.push(line_read(3, last, 0, 1));
  bench.drain();
  bench.host.push(line_write(bench.rng, 4, last, 9, 1));
  bench.drain();
  bench.host.push(line_read(5, last, 0, max_lines));
  bench.drain();
  bench.audit();
  expect_no_held_beats(bench, "init_table");
  print_channel("init_table", watch.near);
  bench.on_cycle = nullptr;
}

// The first near write of every unit under a near write policy: an allocator bitmap byte, a host line write to
// a NEAR page, a metadata write-back from a crowded cache set, a zero fill and the frame writes of a promotion.
// Each must finish within a bound of its own, and then mixed host traffic and the flushed table are checked
// against the model.
void near_first_writes(Bench& bench, WritePolicy policy, const char* name) {
  Layout& l = bench.model.layout;
  l.page_count = 8192;
  l.frame_count = 256;
  bench.clear_table();
  unsigned max_lines = unsigned(bench.args.num("max_lines", 64));

  // NEAR pages, six NEAR pages in cache set 40, ZERO pages and FAR pages. Pages 1,024 apart share a set at the
  // full and at the reduced cache size.
  std::vector<uint64_t> pages, near_pages, crowd, zero_pages, far_pages;
  auto contents = far_contents(32);
  for (uint64_t page = 0; page < 16; page++) {
    bench.preload_near(page, page % 4 == 3 ? random_page(bench.rng) : contents[page]);
    near_pages.push_back(page);
  }
  for (uint64_t way = 0; way < 6; way++) {
    uint64_t page = 40 + 1024 * way;
    bench.preload_near(page, contents[16 + way]);
    crowd.push_back(page);
  }
  for (uint64_t page = 100; page < 108; page++) {
    bench.preload_zero(page);
    zero_pages.push_back(page);
  }
  for (uint64_t i = 0; i < 8; i++) {
    bench.preload_far(200 + i, contents[24 + i], i % 2 == 1);
    far_pages.push_back(200 + i);
  }
  for (auto* group : {&near_pages, &crowd, &zero_pages, &far_pages})
    pages.insert(pages.end(), group->begin(), group->end());

  // +policy_from=STEP keeps the default handshake until that step, so the first write of any one unit can meet
  // the policy on its own
  apply_policy(bench, bench.near, policy);
  const WritePolicy wanted = bench.near.config.write_policy;
  const std::vector<std::string> steps = {"allocator", "host", "metadata", "zero_fill", "promotion", "traffic"};
  const std::string from = bench.args.str("policy_from", steps[0]);
  TB_CHECK(std::find(steps.begin(), steps.end(), from) != steps.end(), "unknown +policy_from=%s", from.c_str());
  if (from != steps[0]) bench.near.config.write_policy = WritePolicy::kAwFirst;
  tb_note("%s: near write policy %s from the %s step on", name, policy_name(wanted), from.c_str());

  WriteWatch watch;
  watch.attach(bench);
  const WriteChannel& near = watch.near;
  const uint64_t trip = round_trip(bench.near);
  auto step = [&](const char* current) {
    if (from != current || from == steps[0]) return;
    bench.run_until([&] { return near.aws == near.bursts && bench.cycle - near.last_busy > 1000; }, 40000,
                    "1,000 cycles without a near write");
    bench.near.config.write_policy = wanted;
  };
  bench.start();

  // Enable starts the bump refills, and each one reads a bitmap line and writes back its byte
  wait_for(bench, watch, "allocator bitmap write after enable", 2 * trip + 200, [&] { return near.b[kAllocator] > 0; });

  // A host write to a NEAR page, behind a metadata fill
  step("host");
  auto write = line_write(bench.rng, 1, near_pages[5], 7, 1);
  bench.host.push(write);
  wait_for(bench, watch, "host line write to a NEAR page", 2 * trip + 100,
           [&] { return write->done && near.b[kHost] > 0; });
  bench.drain();

  // Six reads in one set of four ways evict two entries that the reads made dirty
  step("metadata");
  for (size_t i = 0; i < crowd.size(); i++) bench.host.push(line_read(uint8_t(2 + i), crowd[i], uint8_t(i), 1));
  wait_for(bench, watch, "metadata write-back of an evicted entry", 4 * trip + 200,
           [&] { return near.b[kMetadata] > 0; });
  bench.drain();

  // A one-line write to a ZERO page, which fills a frame with 64 lines of zeros first
  step("zero_fill");
  uint64_t migration_beats = near.beats_done[kMigration];
  write = line_write(bench.rng, 9, zero_pages[2], 30, 1);
  bench.host.push(write);
  wait_for(bench, watch, "zero fill of a ZERO page under a host write", 3 * trip + 4 * kLinesPerPage + 200,
           [&] { return write->done && near.beats_done[kMigration] >= migration_beats + kLinesPerPage; });
  bench.drain();

  // A one-line read of a FAR page promotes it. The read gets its line within 1,200 cycles of the far AR, and
  // the frame writes follow the decoder.
  step("promotion");
  migration_beats = near.beats_done[kMigration];
  auto read = line_read(10, far_pages[1], 12, 1);
  bench.host.push(read);
  wait_for(bench, watch, "frame writes of a promotion from FAR",
           2 * trip + round_trip(bench.far) + 1200 + 4 * kLinesPerPage,
           [&] { return read->done && near.beats_done[kMigration] >= migration_beats + kLinesPerPage; });
  bench.drain();

  // Mixed traffic over every kind of page
  step("traffic");
  TrafficOptions options;
  options.write_percent = 45;
  unsigned count = unsigned(bench.args.num("count", 1000));
  for (unsigned i = 0; i < count; i++) {
    bench.host.push(bounded_txn(bench.rng, pages[bench.rng.below(unsigned(pages.size()))], options, max_lines));
    if (i % 50 == 49) {
      bench.drain(400000);
      bench.run(bench.rng.below(2000));
    }
  }
  bench.drain(400000);

  auto counters = bench.read_counters();
  TB_CHECK(counters[MTC_CNT_PROMOTION] >= 1 && counters[MTC_CNT_ZERO_PAGE] == 0,
           "%s: PROMOTION %u ZERO_PAGE %u", name, counters[MTC_CNT_PROMOTION], counters[MTC_CNT_ZERO_PAGE]);
  print_stats(bench, name);
  bench.audit();
  expect_clean_log(bench, name);
  expect_no_held_beats(bench, name);
  print_channel(name, near);
  bench.on_cycle = nullptr;
}

// Sweep demotions against a far memory under a write policy, with the near tier in its default handshake. The
// first far write must finish within one job watchdog of the sweep start, every compressible page must go FAR,
// and every demoted page must read back.
void far_demotions(Bench& bench, WritePolicy policy, const char* name) {
  Layout& l = bench.model.layout;
  l.page_count = 1024;
  l.frame_count = 64;
  bench.clear_table();
  unsigned max_lines = unsigned(bench.args.num("max_lines", 64));

  // Pages that liblz4 stores in 2,400 bytes leave the block's compressor room to fit them in seven sectors
  const unsigned demotable = 16;
  auto contents = compressible_corpus(demotable, 0, 2400);
  std::vector<uint64_t> pages;
  for (uint64_t page = 0; page < demotable; page++) {
    bench.preload_near(page, contents[page]);
    pages.push_back(page);
  }

  apply_policy(bench, bench.far, policy);
  tb_note("%s: far write policy %s", name, policy_name(bench.far.config.write_policy));
  WriteWatch watch;
  watch.attach(bench);
  const WriteChannel& far = watch.far;
  bench.start();

  // The sweep finds every preloaded page cold at the start of its first turn
  sweep_demoting(bench, uint32_t(l.frame_count));
  wait_for(bench, watch, "first far write of a demotion", job_timeout(bench) + 2000,
           [&] { return far.responses() > 0; });

  // Demotions share one compressor, so a job watchdog for each of them is plenty
  uint64_t bound = uint64_t(demotable) * job_timeout(bench);
  uint64_t start = bench.cycle;
  auto outcomes = [&] {
    return read_counter(bench, MTC_CNT_DEMOTION) + read_counter(bench, MTC_CNT_INCOMPRESSIBLE) +
           read_counter(bench, MTC_CNT_ABORT) + read_counter(bench, MTC_CNT_EMPTY_RING) +
           read_counter(bench, MTC_CNT_ZERO_PAGE);
  };
  while (outcomes() < demotable) {
    if (bench.cycle - start > bound)
      tb_fail("%s: %u of %u demotions ended after %llu cycles: %s", name, outcomes(), demotable,
              (unsigned long long)bound, watch.describe(bench.cycle).c_str());
    bench.run(200);
  }
  quiesce(bench);
  uint32_t demoted = read_counter(bench, MTC_CNT_DEMOTION);
  TB_CHECK(demoted == demotable, "%s: DEMOTION %u for %u compressible pages", name, demoted, demotable);

  TableView table = flushed_table(bench);
  std::vector<uint64_t> far_pages;
  for (uint64_t page : pages)
    if (table.entries.count(page) && table.entries[page].state == kFar) far_pages.push_back(page);
  tb_note("%s: %u demotions, %zu pages FAR, %llu far AWs, %llu far W beats of which %llu ahead of their AW", name,
          demoted, far_pages.size(), (unsigned long long)far.aws, (unsigned long long)far.w_beats,
          (unsigned long long)far.w_ahead);
  TB_CHECK(far_pages.size() == demotable, "%s: %zu of %u pages FAR after %u demotions", name, far_pages.size(),
           demotable, demoted);
  TB_CHECK(far.b[kMigration] == far.aws, "%s: %llu far AWs and %llu B", name, (unsigned long long)far.aws,
           (unsigned long long)far.b[kMigration]);
  bench.audit(false);

  // Read every demoted page whole, which also brings it back near
  for (size_t i = 0; i < far_pages.size(); i++)
    for (unsigned first = 0; first < kLinesPerPage; first += max_lines)
      bench.host.push(line_read(uint8_t(i & 15), far_pages[i], first, std::min(max_lines, kLinesPerPage - first)));
  bench.drain(400000);
  bench.run(4000);
  print_stats(bench, name);
  bench.audit();
  expect_clean_log(bench, name);
  expect_no_held_beats(bench, name);
  bench.on_cycle = nullptr;
}

}  // namespace

TOP_TEST(init_near_aw_after_w) { init_table(bench, WritePolicy::kAwAfterW); }

TOP_TEST(near_first_writes_aw_after_w) {
  near_first_writes(bench, WritePolicy::kAwAfterW, "near_first_writes_aw_after_w");
}

TOP_TEST(near_first_writes_data_first) {
  near_first_writes(bench, WritePolicy::kDataFirst, "near_first_writes_data_first");
}

TOP_TEST(far_demotions_aw_after_w) { far_demotions(bench, WritePolicy::kAwAfterW, "far_demotions_aw_after_w"); }

TOP_TEST(far_demotions_data_first) { far_demotions(bench, WritePolicy::kDataFirst, "far_demotions_data_first"); }
