// Reads that wait for a lock, a job or a write while they hold their read slots
#include <algorithm>

#include "Vmtc_top.h"
#include "mtc_regs.h"
#include "races.h"

namespace {

constexpr unsigned kJobs = 4;

// Host transactions with the cycle each address was first offered. The driver offers the addresses of a
// channel in push order, so the oldest transaction not yet accepted is the one on the port. A transaction that
// waits on something outside the bound is measured from a cycle the test sets once it is known.
struct Timed {
  HostTxnPtr txn;
  std::string label;
  uint64_t offered = 0;
  bool later = false;
  uint64_t from = 0;
};

struct HostTimeline {
  std::vector<Timed> reads, writes;
  size_t next_read = 0, next_write = 0;
  size_t open_read = 0, open_write = 0;
  uint64_t bound = 0;  // cycles from acceptance to the last beat or B, and from offer to acceptance

  HostTxnPtr push(Bench& bench, HostTxnPtr txn, const std::string& label, bool later = false) {
    (txn->write ? writes : reads).push_back(Timed{txn, label, 0, later});
    bench.host.push(txn);
    return txn;
  }

  void measure_from(const HostTxnPtr& txn, uint64_t cycle) {
    for (auto& timed : txn->write ? writes : reads)
      if (timed.txn == txn) timed.from = cycle;
  }

  void measure_later_from(uint64_t cycle) {
    for (auto* list : {&reads, &writes})
      for (auto& timed : *list)
        if (timed.later && !timed.from) timed.from = cycle;
  }

  void sample(Bench& bench) {
    // A failing test steps on to read the log, so the first failure must not fire again
    if (bench.host_frozen) return;
    offer(reads, next_read, bench.top->host_arvalid_i, bench.cycle);
    offer(writes, next_write, bench.top->host_awvalid_i, bench.cycle);
    if (bench.cycle % 64 == 0) {
      overdue(reads, open_read, bench.cycle);
      overdue(writes, open_write, bench.cycle);
    }
  }

  static void offer(std::vector<Timed>& list, size_t& next, bool valid, uint64_t cycle) {
    while (next < list.size() && list[next].txn->accepted) next++;
    if (valid && next < list.size() && !list[next].offered) list[next].offered = cycle;
  }

  // Fails as soon as a transaction passes its bound, naming it
  void overdue(std::vector<Timed>& list, size_t& open, uint64_t cycle) const {
    while (open < list.size() && list[open].txn->done) open++;
    for (size_t i = open; i < list.size(); i++) {
      const Timed& timed = list[i];
      const HostTxn& txn = *timed.txn;
      if (txn.done || timed.later) continue;
      if (txn.accepted)
        TB_CHECK(cycle - txn.accept_cycle <= bound, "%s (%s of page %#llx line %u, %u beats, ID %u) not done %llu "
                 "cycles after its acceptance, bound %llu", timed.label.c_str(), txn.write ? "write" : "read",
                 (unsigned long long)txn.page(), txn.first_line(), txn.len + 1, txn.id,
                 (unsigned long long)(cycle - txn.accept_cycle), (unsigned long long)bound);
      else if (timed.offered)
        TB_CHECK(cycle - timed.offered <= bound, "%s (%s of page %#llx line %u, %u beats) offered for %llu cycles "
                 "and not accepted, bound %llu", timed.label.c_str(), txn.write ? "write" : "read",
                 (unsigned long long)txn.page(), txn.first_line(), txn.len + 1,
                 (unsigned long long)(cycle - timed.offered), (unsigned long long)bound);
    }
  }

  // Every transaction done, OKAY, and within its bounds
  void check(const char* name) const {
    uint64_t worst_wait = 0, worst_read = 0, worst_write = 0;
    for (auto* list : {&reads, &writes})
      for (auto& timed : *list) {
        const HostTxn& txn = *timed.txn;
        TB_CHECK(txn.done, "%s: %s never completed", name, timed.label.c_str());
        TB_CHECK(txn.write ? txn.bresp == kOkay : txn.poisoned_beats() == 0, "%s: %s answered %s", name,
                 timed.label.c_str(), txn.write ? "with an error" : "with poisoned beats");
        TB_CHECK(timed.offered && (!timed.later || timed.from), "%s: %s has no start for its bound", name,
                 timed.label.c_str());
        uint64_t offered = std::max(timed.offered, timed.from), accepted = std::max(txn.accept_cycle, timed.from);
        uint64_t wait = accepted - offered, busy = txn.done_cycle - accepted;
        TB_CHECK(wait <= bound && busy <= bound,
                 "%s: %s waited %llu cycles for acceptance and took %llu more, bound %llu each", name,
                 timed.label.c_str(), (unsigned long long)wait, (unsigned long long)busy, (unsigned long long)bound);
        worst_wait = std::max(worst_wait, wait);
        (txn.write ? worst_write : worst_read) = std::max(txn.write ? worst_write : worst_read, busy);
      }
    std::vector<const Timed*> slowest;
    for (auto* list : {&reads, &writes})
      for (auto& timed : *list) slowest.push_back(&timed);
    std::sort(slowest.begin(), slowest.end(), [](const Timed* a, const Timed* b) {
      return a->txn->done_cycle - std::max(a->offered, a->from) > b->txn->done_cycle - std::max(b->offered, b->from);
    });
    for (size_t i = 0; i < std::min<size_t>(5, slowest.size()); i++) {
      const HostTxn& txn = *slowest[i]->txn;
      tb_note("%s: slow %s, page %#llx lines %u to %u, ID %u, offered %llu accepted %llu done %llu, measured "
              "from %llu", name, slowest[i]->label.c_str(), (unsigned long long)txn.page(), txn.first_line(),
              txn.last_line(), txn.id, (unsigned long long)slowest[i]->offered, (unsigned long long)txn.accept_cycle,
              (unsigned long long)txn.done_cycle, (unsigned long long)std::max(slowest[i]->offered, slowest[i]->from));
    }
    tb_note("%s: %zu reads and %zu writes within %llu cycles; worst wait for acceptance %llu, worst read %llu, "
            "worst write %llu", name, reads.size(), writes.size(), (unsigned long long)bound,
            (unsigned long long)worst_wait, (unsigned long long)worst_read, (unsigned long long)worst_write);
  }
};

// Migration traffic at the ports: stream reads of preloaded pages, demand frame writes and demotion frame reads
struct JobWatch {
  PortMonitor ports;
  std::map<uint64_t, uint64_t> page_of_sector;
  std::map<uint64_t, uint64_t> stream_read;  // page, cycle of its latest stream read
  std::vector<uint64_t> demand_frame_writes, frame_reads;
  std::function<void(uint64_t frame)> on_frame_read;

  void attach(Bench& bench, HostTimeline& timeline, const std::vector<PreloadedFar>& loaded) {
    for (auto& far : loaded) page_of_sector[far.sector] = far.page;
    const Layout& layout = bench.model.layout;
    ports.on_burst = [this, &bench, &layout](const PortBurst& burst) {
      if (burst.far && !burst.write && burst.addr % kSectorBytes == 0) {
        auto found = page_of_sector.find(burst.addr / kSectorBytes);
        if (found != page_of_sector.end()) stream_read[found->second] = bench.cycle;
      }
      if (burst.frame_write() && !burst.background()) demand_frame_writes.push_back(bench.cycle);
      if (!burst.frame_read() || burst.addr < layout.frame_base || burst.addr % 4096) return;
      frame_reads.push_back(bench.cycle);
      if (on_frame_read) on_frame_read((burst.addr - layout.frame_base) / 4096);
    };
    bench.on_cycle = [this, &bench, &timeline] {
      ports.sample(bench);
      timeline.sample(bench);
    };
  }

  bool stream_since(uint64_t page, uint64_t cycle) const {
    auto found = stream_read.find(page);
    return found != stream_read.end() && found->second >= cycle;
  }

  // Migration bursts since a cycle, by kind and job slot, for a failure message
  std::string describe(uint64_t since) const {
    unsigned frame_reads = 0, frame_writes = 0, far_reads = 0, far_writes = 0, slots[4] = {};
    uint64_t last = 0;
    for (auto& burst : ports.bursts) {
      if (burst.cycle < since || !burst.migration()) continue;
      frame_reads += burst.frame_read();
      frame_writes += burst.frame_write();
      far_reads += burst.far && !burst.write;
      far_writes += burst.far && burst.write;
      slots[burst.slot()]++;
      last = burst.cycle;
    }
    char text[200];
    snprintf(text, sizeof text, "since %llu: %u frame reads, %u frame writes, %u far reads, %u far writes, by job slot "
             "%u %u %u %u, last at %llu", (unsigned long long)since, frame_reads, frame_writes, far_reads, far_writes,
             slots[0], slots[1], slots[2], slots[3], (unsigned long long)last);
    return text;
  }

  uint64_t first_frame_read(uint64_t since) const {
    for (uint64_t cycle : frame_reads)
      if (cycle >= since) return cycle;
    return 0;
  }

  unsigned frame_writes_between(uint64_t from, uint64_t to) const {
    unsigned count = 0;
    for (uint64_t cycle : demand_frame_writes) count += cycle >= from && cycle < to;
    return count;
  }
};

// Write data that LZ4 packs well, so a written page can still be demoted
HostTxnPtr packable_write(Rng& rng, uint8_t id, uint64_t page, unsigned first_line, unsigned lines) {
  auto txn = line_write(rng, id, page, first_line, lines);
  for (auto& data : txn->wdata) {
    uint32_t word = uint32_t(rng.next());
    for (unsigned i = 0; i < kLineBytes; i++) data[i] = uint8_t(word >> (8 * (i % 4)));
  }
  return txn;
}

void apply_sweep(Bench& bench, uint32_t low_watermark) {
  set_policy(bench, low_watermark, 0x3ffffff, 0, 0x100000, 0x100000);
  bench.apb_write(MTC_SWEEP_INTERVAL, 1);
}

// One page lock case. The blocker starts the job, and once its first burst is out a one-line read of another
// line of the page looks the page up and finds it locked. A 64-line read behind it needs every read slot, so it
// gets them only after the one-line read has returned its beat, and the reads after it wait on the AR channel.
struct LockCase {
  const char* name;
  HostTxnPtr blocker;
  uint64_t page;
  std::function<bool(uint64_t since)> job_started;
  unsigned waiting_line;
  HostTxnPtr behind;
  std::vector<HostTxnPtr> after;
};

void run_lock_case(Bench& bench, HostTimeline& timeline, LockCase& c, uint64_t job) {
  std::string name = c.name;
  uint64_t pushed = bench.cycle;
  timeline.push(bench, c.blocker, name + " blocker");
  bench.run_until([&] { return c.job_started(pushed); }, job, (name + " job start").c_str());
  auto waiting =
      timeline.push(bench, line_read(uint8_t(c.blocker->id + 1), c.page, c.waiting_line, 1), name + " waiting read");
  timeline.push(bench, c.behind, name + " 64-line read");
  for (size_t i = 0; i < c.after.size(); i++)
    timeline.push(bench, c.after[i], name + " later read " + std::to_string(i));
  bench.drain(400000);

  tb_note("%s: blocker accepted %llu done %llu, waiting read accepted %llu done %llu, 64-line read accepted %llu "
          "first beat %llu done %llu", c.name, (unsigned long long)c.blocker->accept_cycle,
          (unsigned long long)c.blocker->done_cycle, (unsigned long long)waiting->accept_cycle,
          (unsigned long long)waiting->done_cycle, (unsigned long long)c.behind->accept_cycle,
          (unsigned long long)c.behind->first_cycle, (unsigned long long)c.behind->done_cycle);
  TB_CHECK(waiting->accept_cycle < c.blocker->done_cycle, "%s: the waiting read came after the blocker had finished",
           c.name);
  TB_CHECK(c.behind->first_cycle > waiting->done_cycle,
           "%s: the 64-line read returned a beat at %llu while the one-line read still held its slot until %llu",
           c.name, (unsigned long long)c.behind->first_cycle, (unsigned long long)waiting->done_cycle);
  TB_CHECK(c.after.empty() || c.after[0]->accept_cycle > waiting->done_cycle,
           "%s: the read after the 64-line read was accepted at %llu, before the one-line read's beat at %llu", c.name,
           (unsigned long long)c.after[0]->accept_cycle, (unsigned long long)waiting->done_cycle);
}

}  // namespace

// One-line reads wait for the lock of a promotion, a zero fill, a serve job and a demotion while a 64-line read
// waits behind them for the read slots, first with free frames, then with none and a write waiting for a frame
TOP_TEST(read_slots_behind_locked_page) {
  Layout& layout = bench.model.layout;
  layout.page_count = 320;
  layout.frame_count = 24;
  bench.clear_table();
  auto near_contents = compressible_of_class(PageClass::Python, 16);
  std::vector<uint64_t> pages;
  for (unsigned i = 0; i < 16; i++) {
    bench.preload_near(10 + i, near_contents[i]);
    pages.push_back(10 + i);
  }
  auto far_pages = far_contents(32);
  std::vector<PreloadedFar> loaded;
  for (unsigned i = 0; i < 32; i++) {
    loaded.push_back(bench.preload_far(100 + i, far_pages[i], i % 3 == 2));
    pages.push_back(100 + i);
  }
  for (uint64_t page = 300; page < 320; page++) {
    bench.preload_zero(page);
    pages.push_back(page);
  }
  fixed_latency(bench.near, 30);
  fixed_latency(bench.far, 30);
  bench.start(false);
  TB_CHECK(bench.apb_read(MTC_FREE_FRAMES) == 8, "FREE_FRAMES %u with 16 of 24 frames preloaded",
           bench.apb_read(MTC_FREE_FRAMES));
  apply_sweep(bench, 0);
  bench.enable(true, true);
  full_speed_host(bench);

  // A read that meets a lock waits for that job and then runs its own, and a job that waits for a stream buffer
  // waits behind the two decodes holding them. Each job ends within JOB_TIMEOUT of taking a stream buffer or the
  // compressor, or logs a timeout. We allow four, which also covers the ten FAR reads below that queue for lock
  // entries while the write waits.
  const uint64_t job = job_timeout(bench);
  HostTimeline timeline;
  timeline.bound = kJobs * job;
  bench.watchdog_cycles = 2 * timeline.bound;
  JobWatch watch;
  watch.attach(bench, timeline, loaded);
  auto stream_of = [&](uint64_t page) {
    return [&watch, page](uint64_t since) { return watch.stream_since(page, since); };
  };
  auto zero_fill = [&](uint64_t since) {
    return !watch.demand_frame_writes.empty() && watch.demand_frame_writes.back() >= since;
  };

  // Free frames: a read promotion, a write promotion and a zero fill
  std::vector<LockCase> with_frames = {
      {"read promotion", line_read(1, 100, 0, 1), 100, stream_of(100), 9, line_read(3, 100, 0, 64),
       {line_read(4, 11, 5, 1), line_read(5, 101, 0, 64), line_read(6, 101, 33, 1), line_read(7, 12, 0, 64)}},
      {"write promotion", packable_write(bench.rng, 8, 102, 3, 1), 102, stream_of(102), 40,
       line_read(10, 13, 0, 64), {line_read(11, 102, 0, 64), line_read(12, 103, 17, 1), line_read(13, 103, 0, 64)}},
      {"zero fill", packable_write(bench.rng, 14, 300, 0, 1), 300, zero_fill, 33, line_read(16, 300, 0, 64),
       {line_read(17, 14, 63, 1), line_read(18, 104, 0, 64)}},
  };
  for (auto& c : with_frames) run_lock_case(bench, timeline, c, job);

  // Zero fills take the free frames
  uint64_t next_zero = 301;
  for (unsigned i = 0; i < 24 && bench.apb_read(MTC_FREE_FRAMES) > 0; i++) {
    timeline.push(bench, packable_write(bench.rng, 19, next_zero++, 0, 1), "frame taker");
    bench.drain(100000);
    bench.run(200);
  }
  TB_CHECK(bench.apb_read(MTC_FREE_FRAMES) == 0, "FREE_FRAMES %u after the zero fills",
           bench.apb_read(MTC_FREE_FRAMES));

  // No free frame: reads of FAR pages are served
  uint32_t promotions = read_counter(bench, MTC_CNT_PROMOTION), serves = read_counter(bench, MTC_CNT_SERVE);
  LockCase serve = {"serve", line_read(20, 105, 0, 1), 105, stream_of(105), 50, line_read(22, 15, 0, 64),
                    {line_read(23, 106, 0, 64), line_read(24, 107, 0, 64), line_read(25, 108, 12, 1),
                     line_read(26, 109, 40, 1), line_read(27, 16, 0, 64)}};
  run_lock_case(bench, timeline, serve, job);
  uint32_t promoted = read_counter(bench, MTC_CNT_PROMOTION) - promotions;
  uint32_t served = read_counter(bench, MTC_CNT_SERVE) - serves;
  tb_note("serve: PROMOTION +%u SERVE +%u for six reads of five FAR pages", promoted, served);
  TB_CHECK(promoted == 0, "%u reads promoted with no free frame", promoted);
  TB_CHECK(served >= 5, "SERVE rose by %u for reads of five FAR pages", served);

  // A write to a FAR page waits for a frame, and a read of its line waits for it while holding a slot. They and
  // the reads queued behind them wait for the sweep to find a page to demote, which no bound covers, so the write
  // is measured from the first demotion's frame read and the others from the write's B.
  const uint64_t write_page = 110;
  const uint64_t write_pushed = bench.cycle;
  auto write =
      timeline.push(bench, packable_write(bench.rng, 30, write_page, 21, 1), "write waiting for a frame", true);
  bench.run(300);
  auto hazard = timeline.push(bench, line_read(31, write_page, 21, 1), "read of the waiting write's line", true);

  // A serve job locks another page, and a one-line read of it waits for the unlock
  uint64_t pushed = bench.cycle;
  auto blocker = timeline.push(bench, line_read(32, 111, 0, 1), "serve blocker beside the write");
  bench.run_until([&] { return watch.stream_since(111, pushed); }, job, "the serve job of page 0x6f");
  auto waiting = timeline.push(bench, line_read(33, 111, 7, 1), "read waiting for the serve beside the write");
  bench.run_until([&] { return blocker->done && waiting->done; }, timeline.bound, "the reads beside the write");
  bench.run(500);
  TB_CHECK(!write->done, "the write to FAR page %#llx completed with no free frame and no demotion",
           (unsigned long long)write_page);

  // Demotions start, and one-line reads of FAR pages compete with them and the write for lock entries
  apply_sweep(bench, 2);
  const uint64_t sweep_on = bench.cycle;
  for (unsigned i = 0; i < 10; i++)
    timeline.push(bench, line_read(uint8_t(40 + i), 113 + i, (7 * i) % 64, 1), "FAR read beside the write");
  auto behind = timeline.push(bench, line_read(34, 17, 0, 64), "64-line read behind the waiting reads", true);
  timeline.push(bench, line_read(35, 112, 0, 64), "64-line FAR read behind", true);
  timeline.push(bench, line_read(36, write_page, 50, 1), "read of another line of the written page", true);
  for (unsigned i = 0; i < 4; i++)
    timeline.push(bench, line_read(uint8_t(50 + i), 123 + i, 63 - i, 1), "FAR read after the 64-line reads", true);
  timeline.push(bench, line_read(37, 18, 0, 64), "64-line NEAR read last", true);

  // The first frame freed goes to the waiting write, so it answers within two jobs of the first demotion
  const uint32_t write_limit = bench.apb_read(MTC_WRITE_WAIT_TIMEOUT);
  while (!write->done) {
    TB_CHECK(bench.cycle - write->accept_cycle <= write_limit, "the write to FAR page %#llx has no B %llu cycles "
             "after its acceptance, FREE_FRAMES %u, migration bursts %s", (unsigned long long)write_page,
             (unsigned long long)(bench.cycle - write->accept_cycle), bench.apb_read(MTC_FREE_FRAMES),
             watch.describe(sweep_on).c_str());
    bench.run(16);
  }
  const uint64_t demotion = watch.first_frame_read(sweep_on);
  TB_CHECK(demotion && write->done_cycle - demotion <= 2 * job,
           "the write answered at %llu, first demotion frame read at %llu, bound two JOB_TIMEOUT",
           (unsigned long long)write->done_cycle, (unsigned long long)demotion);
  timeline.measure_from(write, demotion);
  timeline.measure_later_from(write->done_cycle);
  bench.drain(400000);

  uint64_t job_start = watch.stream_read.count(write_page) ? watch.stream_read[write_page] : 0;
  unsigned taken = watch.frame_writes_between(write_pushed, job_start ? job_start : bench.cycle);
  tb_note("write waiting: accepted %llu, demotions enabled %llu, first frame read %llu, its promotion's stream read "
          "%llu, B %llu; read of its line done %llu, 64-line read behind accepted %llu first beat %llu; %u demand "
          "frame writes before the write's promotion",
          (unsigned long long)write->accept_cycle, (unsigned long long)sweep_on, (unsigned long long)demotion,
          (unsigned long long)job_start,
          (unsigned long long)write->done_cycle, (unsigned long long)hazard->done_cycle,
          (unsigned long long)behind->accept_cycle, (unsigned long long)behind->first_cycle, taken);
  TB_CHECK(job_start > sweep_on, "the write's promotion never read its stream");
  TB_CHECK(taken == 0, "%u demand frame writes while the write waited for a frame, so a read took a frame", taken);
  TB_CHECK(behind->first_cycle > hazard->done_cycle, "the 64-line read returned a beat while a slot was held");

  // Reads of pages under demotion, looked up in every stage of the demotion. The sweep stops first, so the
  // flushed table names the owner of every frame until a demotion reads it.
  apply_sweep(bench, 0);
  quiesce(bench);
  bench.enable(true, true);
  TableView table = flushed_table(bench);
  struct Demoting {
    uint64_t page, frame_read;
    HostTxnPtr read;
  };
  std::vector<Demoting> demoting;
  std::set<uint64_t> frames_seen;
  watch.on_frame_read = [&](uint64_t frame) {
    if (!frames_seen.insert(frame).second || demoting.size() >= 6) return;
    auto owner = table.slot_owner[0].find(frame);
    if (owner == table.slot_owner[0].end()) return;
    uint64_t page = owner->second;
    unsigned index = unsigned(demoting.size()) + 1;
    auto read = timeline.push(bench, line_read(uint8_t(60 + index), page, (11 * index) % 64, 1),
                              "read of a demoting page");
    demoting.push_back({page, bench.cycle, read});
    timeline.push(bench, line_read(uint8_t(70 + index), page, 0, 64), "64-line read of a demoting page");
    timeline.push(bench, line_read(uint8_t(80 + index), 100 + index, 0, 1), "read after a demoting page");
  };
  apply_sweep(bench, uint32_t(layout.frame_count));
  bench.run_until([&] { return demoting.size() >= 6; }, 8 * job, "six demotions to read their frames");
  bench.drain(400000);
  watch.on_frame_read = nullptr;
  std::string text;
  for (auto& d : demoting)
    text += " page " + std::to_string(d.page) + " frame read " + std::to_string(d.frame_read) + " read done " +
            std::to_string(d.read->done_cycle) + ",";
  tb_note("demotion:%s", text.c_str());
  apply_sweep(bench, 0);
  quiesce(bench);

  // Read back, counters and log
  for (size_t i = 0; i < pages.size(); i++)
    timeline.push(bench, line_read(uint8_t(i % 16), pages[i], 0, 64), "read-back");
  bench.drain(400000);
  timeline.check("read_slots_behind_locked_page");
  auto counters = bench.read_counters();
  tb_note("read_slots_behind_locked_page: PROMOTION %u SERVE %u DEMOTION %u ABORT %u JOB_TIMEOUT %u CAPACITY %u",
          counters[MTC_CNT_PROMOTION], counters[MTC_CNT_SERVE], counters[MTC_CNT_DEMOTION], counters[MTC_CNT_ABORT],
          counters[MTC_CNT_JOB_TIMEOUT], counters[MTC_CNT_CAPACITY]);
  TB_CHECK(counters[MTC_CNT_JOB_TIMEOUT] == 0 && counters[MTC_CNT_CAPACITY] == 0, "JOB_TIMEOUT %u CAPACITY %u",
           counters[MTC_CNT_JOB_TIMEOUT], counters[MTC_CNT_CAPACITY]);
  TB_CHECK(counters[MTC_CNT_DEMOTION] > 0, "no demotion committed");
  expect_clean_log(bench, "read_slots_behind_locked_page");
  bench.on_cycle = nullptr;
  print_stats(bench, "read_slots_behind_locked_page");
  bench.audit();
}

// A full near tier under demotion and a mix of 64-line FAR reads, one-line reads and writes of 1 to 64 lines to
// FAR and NEAR pages. Every transaction must answer OKAY within its bound.
TOP_TEST(read_slots_full_near_write_mix) {
  Layout& layout = bench.model.layout;
  layout.page_count = 192;
  layout.frame_count = 16;
  bench.clear_table();
  auto near_contents = compressible_of_class(PageClass::Python, 16);
  std::vector<uint64_t> near_pages, far_pages;
  for (unsigned i = 0; i < 16; i++) {
    bench.preload_near(10 + i, near_contents[i]);
    near_pages.push_back(10 + i);
  }
  auto contents = far_contents(48);
  std::vector<PreloadedFar> loaded;
  for (unsigned i = 0; i < 48; i++) {
    loaded.push_back(bench.preload_far(100 + i, contents[i], i % 3 == 2));
    far_pages.push_back(100 + i);
  }
  fixed_latency(bench.near, 30);
  fixed_latency(bench.far, 30);
  bench.start(false);
  TB_CHECK(bench.apb_read(MTC_FREE_FRAMES) == 0, "FREE_FRAMES %u with every frame preloaded",
           bench.apb_read(MTC_FREE_FRAMES));
  apply_sweep(bench, 2);
  bench.enable(true, true);
  full_speed_host(bench);

  // With at most most_writes writes open, a write waits for at most that many frames, each freed by a demotion
  // that ends within JOB_TIMEOUT of taking the compressor, and then for its own promotion
  const uint64_t job = job_timeout(bench);
  const unsigned count = unsigned(bench.args.num("count", 400));
  const unsigned most_open = unsigned(bench.args.num("open", 8));
  const unsigned most_writes = unsigned(bench.args.num("writes", 3));
  HostTimeline timeline;
  timeline.bound = (most_writes + 1) * job;
  bench.watchdog_cycles = 2 * timeline.bound;
  JobWatch watch;
  watch.attach(bench, timeline, loaded);

  // The sweep's first turn fills the metadata cache and clears the reference bits, which no bound covers, so
  // the traffic starts at the first demotion's frame read, with the near tier still full
  const uint32_t write_limit = bench.apb_read(MTC_WRITE_WAIT_TIMEOUT);
  bench.run_until([&] { return !watch.frame_reads.empty(); }, write_limit, "the first demotion to read its frame");
  TB_CHECK(bench.apb_read(MTC_FREE_FRAMES) == 0, "FREE_FRAMES %u before the first demotion has committed",
           bench.apb_read(MTC_FREE_FRAMES));
  tb_note("read_slots_full_near_write_mix: first demotion frame read at %llu",
          (unsigned long long)watch.frame_reads[0]);

  unsigned open = 0, writes_open = 0, far_reads = 0, short_reads = 0, writes = 0;
  for (unsigned pushed = 0; pushed < count;) {
    while (open < most_open && pushed < count) {
      unsigned pick = bench.rng.below(100);
      if (pick >= 55 && writes_open >= most_writes) pick = bench.rng.below(55);
      uint8_t id = uint8_t(bench.rng.below(16));
      HostTxnPtr txn;
      if (pick < 25) {
        txn = line_read(id, far_pages[bench.rng.below(48)], 0, 64);
        timeline.push(bench, txn, "64-line FAR read");
        far_reads++;
      } else if (pick < 55) {
        uint64_t page = bench.rng.chance(50) ? far_pages[bench.rng.below(48)] : near_pages[bench.rng.below(16)];
        txn = line_read(id, page, bench.rng.below(64), 1);
        timeline.push(bench, txn, "one-line read");
        short_reads++;
      } else {
        uint64_t page = bench.rng.chance(50) ? far_pages[bench.rng.below(48)] : near_pages[bench.rng.below(16)];
        unsigned lines = bench.rng.chance(30) ? 64 : bench.rng.range(1, 64);
        txn = packable_write(bench.rng, id, page, bench.rng.below(65 - lines), lines);
        timeline.push(bench, txn, "write of " + std::to_string(lines) + " lines");
        writes++;
        writes_open++;
        txn->on_done = [&writes_open, &open](HostTxn&) {
          writes_open--;
          open--;
        };
      }
      if (!txn->write) txn->on_done = [&open](HostTxn&) { open--; };
      open++;
      pushed++;
    }
    bench.run(1 + bench.rng.below(40));
  }
  bench.drain(400000);
  auto counters = bench.read_counters();
  tb_note("read_slots_full_near_write_mix: %u 64-line FAR reads, %u one-line reads, %u writes; PROMOTION %u SERVE %u "
          "DEMOTION %u ZERO_PAGE %u INCOMPRESSIBLE %u ABORT %u JOB_TIMEOUT %u CAPACITY %u",
          far_reads, short_reads, writes, counters[MTC_CNT_PROMOTION], counters[MTC_CNT_SERVE],
          counters[MTC_CNT_DEMOTION], counters[MTC_CNT_ZERO_PAGE], counters[MTC_CNT_INCOMPRESSIBLE],
          counters[MTC_CNT_ABORT], counters[MTC_CNT_JOB_TIMEOUT], counters[MTC_CNT_CAPACITY]);
  TB_CHECK(counters[MTC_CNT_JOB_TIMEOUT] == 0 && counters[MTC_CNT_CAPACITY] == 0, "JOB_TIMEOUT %u CAPACITY %u",
           counters[MTC_CNT_JOB_TIMEOUT], counters[MTC_CNT_CAPACITY]);
  TB_CHECK(counters[MTC_CNT_DEMOTION] > 0 && counters[MTC_CNT_SERVE] > 0, "DEMOTION %u SERVE %u",
           counters[MTC_CNT_DEMOTION], counters[MTC_CNT_SERVE]);
  expect_clean_log(bench, "read_slots_full_near_write_mix");

  // Read back every page and audit the table and the allocator
  apply_sweep(bench, 0);
  quiesce(bench);
  for (auto* group : {&near_pages, &far_pages})
    for (uint64_t page : *group) timeline.push(bench, line_read(uint8_t(page % 16), page, 0, 64), "read-back");
  bench.drain(400000);
  timeline.check("read_slots_full_near_write_mix");
  bench.on_cycle = nullptr;
  print_stats(bench, "read_slots_full_near_write_mix");
  bench.audit();
  save_and_audit(bench, "read_slots_full_near_write_mix");
}
