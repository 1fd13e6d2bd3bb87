// Random host traffic while demotions and promotions keep the near tier full
#include <algorithm>

#include "mtc_regs.h"
#include "races.h"

namespace {

// Corpus pages with room for a few extra literals, so a stamped copy still fits in 7 sectors
std::vector<std::shared_ptr<PageBytes>> roomy_pages() {
  std::vector<std::shared_ptr<PageBytes>> pages;
  for (auto& page : corpus_pages()) {
    if (page.kind != PageClass::Elf && page.kind != PageClass::Python) continue;
    auto bytes = std::make_shared<PageBytes>(page.bytes);
    int length = lz4_length(*bytes);
    if (length > 0 && length <= 2800) pages.push_back(bytes);
  }
  TB_CHECK(pages.size() >= 16, "corpus has only %zu pages that compress to 2,800 bytes", pages.size());
  return pages;
}

// A random word at the start of every line makes each copy of a corpus page its own
std::shared_ptr<PageBytes> stamped(Rng& rng, const PageBytes& source) {
  auto page = std::make_shared<PageBytes>(source);
  for (unsigned line = 0; line < kLinesPerPage; line++)
    for (unsigned i = 0; i < 4; i++) (*page)[64 * line + i] = uint8_t(rng.next());
  int length = lz4_length(*page);
  if (length <= 0 || length > 3400) *page = source;
  return page;
}

enum Group { kReadSet, kWriteSet, kColdRead, kColdWrite, kGroups };

struct TrafficMix {
  Rng& rng;
  std::vector<uint64_t> groups[kGroups];
  std::vector<Line> bodies;  // written lines repeat these, so that written pages stay compressible
  size_t cursor = 0;

  explicit TrafficMix(Rng& r) : rng(r) {}

  // The write set is filled like a ring of buffers, mostly moving on to the next page
  uint64_t page(Group group) {
    auto& pages = groups[group];
    if (group != kWriteSet) return pages[rng.below(unsigned(pages.size()))];
    if (rng.chance(70)) cursor = (cursor + 1) % pages.size();
    return pages[cursor];
  }

  // Half of the bursts are short, the rest spread up to a whole page
  unsigned lines() {
    unsigned pick = rng.below(4);
    return pick < 2 ? rng.range(1, 4) : pick == 2 ? rng.range(5, 32) : rng.range(33, 64);
  }

  HostTxnPtr write(Group group) {
    uint64_t target = page(group);
    uint8_t id = uint8_t(rng.below(16));
    if (rng.chance(10)) {
      unsigned size = rng.below(6);
      unsigned bytes = 1u << size;
      unsigned beats = rng.range(1, 8);
      uint64_t offset = uint64_t(bytes) * rng.below((kPageBytes - beats * bytes) / bytes + 1);
      return make_write(id, (target << 12) + offset, beats - 1, size, kIncr, rng, rng.chance(50));
    }
    unsigned count = lines();
    auto txn = line_write(rng, id, target, rng.below(kLinesPerPage - count + 1), count);
    for (auto& data : txn->wdata) {
      const Line& body = bodies[rng.below(unsigned(bodies.size()))];
      memcpy(data.data() + 4, body.data() + 4, 60);
    }
    return txn;
  }

  HostTxnPtr read(Group group) {
    uint64_t target = page(group);
    unsigned count = lines();
    return line_read(uint8_t(rng.below(16)), target, rng.below(kLinesPerPage - count + 1), count);
  }
};

}  // namespace

// Writes and reads of 1 to 64 lines with many outstanding, over a working set four times the near tier. Reads
// keep a read set of NEAR pages in use, writes stream over a write set, and a few requests at a time go to cold
// FAR and ZERO pages. A cold write waits for a frame from a demotion while longer writes behind it wait for
// its write slots. With a healthy memory every request must answer OKAY well within WRITE_WAIT_TIMEOUT.
TOP_TEST(migration_write_traffic) {
  Layout& layout = bench.model.layout;
  Rng& rng = bench.rng;
  layout.page_count = 256;
  layout.frame_count = rng.range(24, 47);
  const unsigned frames = unsigned(layout.frame_count);
  bench.clear_table();

  // Working set spread over the page space: NEAR pages first, then FAR, then ZERO
  std::vector<uint64_t> order;
  for (uint64_t page = 0; page < layout.page_count; page++) order.push_back(page);
  for (size_t i = order.size() - 1; i > 0; i--) std::swap(order[i], order[rng.below(unsigned(i + 1))]);
  auto sources = roomy_pages();
  const unsigned working = 4 * frames;
  for (unsigned i = 0; i < working; i++) {
    if (i < frames)
      bench.preload_near(order[i], stamped(rng, *sources[i % sources.size()]));
    else if (i < 3 * frames)
      bench.preload_far(order[i], stamped(rng, *sources[i % sources.size()]));
    else
      bench.preload_zero(order[i]);
  }

  // The NEAR pages form a read set, a write set and four cold pages, and half of the FAR pages are only read
  TrafficMix mix(rng);
  const unsigned write_set = rng.range(8, 14);
  const unsigned read_set = frames - write_set - 4;
  auto at = [&](unsigned index) { return order.begin() + index; };
  mix.groups[kReadSet].assign(at(0), at(read_set));
  mix.groups[kWriteSet].assign(at(read_set), at(read_set + write_set));
  mix.groups[kColdRead].assign(at(frames), at(2 * frames));
  mix.groups[kColdWrite].assign(at(read_set + write_set), at(frames));
  mix.groups[kColdWrite].insert(mix.groups[kColdWrite].end(), at(2 * frames), at(working));
  for (unsigned i = 0; i < 16; i++) {
    Line body;
    memcpy(body.data(), sources[i % sources.size()]->data() + 64 * ((7 * i) % kLinesPerPage), 64);
    mix.bodies.push_back(body);
  }

  bench.near.config.latency_min = bench.far.config.latency_min = 20;
  bench.near.config.latency_max = bench.far.config.latency_max = 60;
  bench.near.config.ready_percent = bench.far.config.ready_percent = 100;
  bench.start(false);
  TB_CHECK(bench.apb_read(MTC_FREE_FRAMES) == 0, "FREE_FRAMES %u with every frame preloaded",
           bench.apb_read(MTC_FREE_FRAMES));
  const uint32_t low = rng.range(1, 3);
  const uint32_t high = low + rng.below(3);
  const uint32_t interval = rng.range(4, 8);
  bench.apb_write(MTC_LOW_WATERMARK, low);
  bench.apb_write(MTC_HIGH_WATERMARK, high);
  bench.apb_write(MTC_SWEEP_INTERVAL, interval);
  bench.apb_write(MTC_BW_BYTES, 0x100000);
  bench.apb_write(MTC_BW_BURST, 0x100000);
  const uint32_t write_wait = bench.apb_read(MTC_WRITE_WAIT_TIMEOUT);
  bench.enable(true, true);
  full_speed_host(bench);
  bench.host.config.max_w_ahead = bench.host.config.max_writes;
  tb_note("migration_write_traffic: %u frames, %u pages (%u NEAR, %u FAR, %u ZERO), read set %u, write set %u, "
          "LOW_WATERMARK %u HIGH_WATERMARK %u SWEEP_INTERVAL %u",
          frames, working, frames, 2 * frames, frames, read_set, write_set, low, high, interval);

  // At most 8 writes to cold pages are open, and each needs one frame. Pages of a stalled write stream go
  // cold within two turns of the hand (4,096 cycles at SWEEP_INTERVAL 8), and back-to-back demotions then
  // free a frame about every 650 cycles, so with 1,000 cycles for its own promotion a write waits about
  // 10,000 cycles at worst. A read of a FAR page can wait about as long for a lock entry while writes wait
  // for frames. Seeds 1 to 24 gave up to 14,824 cycles, on small near tiers where many demotions are
  // aborted, so the estimate is low. We allow 20,000 cycles, under a third of WRITE_WAIT_TIMEOUT.
  const uint64_t bound = bench.args.num("bound", 20000);
  bench.watchdog_cycles = 2 * bound;

  std::vector<HostTxnPtr> open;
  uint64_t longest_write = 0, longest_read = 0;
  unsigned open_writes = 0, open_reads = 0, cold_writes = 0, cold_reads = 0;
  auto push = [&](const HostTxnPtr& txn, bool cold) {
    (txn->write ? open_writes : open_reads)++;
    if (cold) (txn->write ? cold_writes : cold_reads)++;
    // The model fails any answer other than OKAY, since no page here may fail
    txn->on_done = [&, cold](HostTxn& done) {
      uint64_t waited = done.done_cycle - done.accept_cycle;
      if (cold) (done.write ? cold_writes : cold_reads)--;
      if (done.write) {
        open_writes--;
        longest_write = std::max(longest_write, waited);
      } else {
        open_reads--;
        longest_read = std::max(longest_read, waited);
      }
    };
    open.push_back(txn);
    bench.host.push(txn);
  };

  auto describe = [](const HostTxn& txn) {
    char text[160];
    snprintf(text, sizeof text, "%s ID %#x page %#llx lines %u-%u (%u beats, %u done)", txn.write ? "write" : "read",
             txn.id, (unsigned long long)txn.page(), txn.first_line(), txn.last_line(), txn.len + 1,
             txn.write ? txn.beats_sent : txn.beats_seen);
    return std::string(text);
  };

  // The oldest request past the bound, and the write whose W beats hold up the channel
  bool reported = false;
  auto check_waits = [&] {
    open.erase(std::remove_if(open.begin(), open.end(), [](const HostTxnPtr& txn) { return txn->done; }),
               open.end());
    const HostTxn* late = nullptr;
    const HostTxn* w_head = nullptr;
    for (auto& txn : open) {
      if (!txn->accepted) continue;
      if (!late && bench.cycle - txn->accept_cycle > bound) late = txn.get();
      if (!w_head && txn->write && txn->beats_sent <= txn->len) w_head = txn.get();
    }
    if (!late || reported) return;
    reported = true;
    tb_note("migration_write_traffic: longest write wait so far %llu cycles, DEMOTION %u PROMOTION %u ABORT %u",
            (unsigned long long)longest_write, read_counter(bench, MTC_CNT_DEMOTION),
            read_counter(bench, MTC_CNT_PROMOTION), read_counter(bench, MTC_CNT_ABORT));
    tb_fail("%s waited %llu cycles since its address handshake (bound %llu), W channel at %s, %u writes and %u "
            "reads open",
            describe(*late).c_str(), (unsigned long long)(bench.cycle - late->accept_cycle),
            (unsigned long long)bound, w_head ? describe(*w_head).c_str() : "no write", open_writes, open_reads);
  };

  // Phases with their own numbers of open requests. Reads never pause, so that the read set stays in use,
  // and one phase in ten has no writes.
  const uint64_t end = bench.cycle + bench.args.num("cycles", 500000);
  uint32_t most_free = 0;
  while (bench.cycle < end) {
    unsigned phase = rng.range(2000, 8000);
    unsigned write_cap = rng.chance(10) ? 0 : rng.range(16, 32);
    unsigned read_cap = rng.range(16, 48);
    unsigned cold_write_cap = rng.range(1, 8);
    unsigned cold_read_cap = rng.chance(33) ? rng.range(1, 2) : 0;
    for (unsigned step = 0; step < phase; step++) {
      while (open_writes < write_cap) {
        bool cold = cold_writes < cold_write_cap && rng.chance(25);
        push(mix.write(cold ? kColdWrite : kWriteSet), cold);
      }
      while (open_reads < read_cap) {
        bool cold = cold_reads < cold_read_cap && rng.chance(25);
        // Written pages are read only while no write is open. A read that waits for a write holds up the
        // reads behind it, and the read set would then go cold.
        Group group = cold ? kColdRead : kReadSet;
        if (!cold && open_writes == 0 && rng.chance(50)) group = rng.chance(50) ? kWriteSet : kColdWrite;
        push(mix.read(group), cold);
      }
      bench.step();
      if (step % 64 == 0) check_waits();
    }
    most_free = std::max(most_free, bench.apb_read(MTC_FREE_FRAMES));
  }
  bench.host.last_progress = bench.cycle;
  bench.run_until(
      [&] {
        if (bench.cycle % 64 == 0) check_waits();
        return bench.host.idle();
      },
      4 * bound, "the last requests to complete");
  bench.model.check_settled();

  quiesce(bench, 20000);
  auto counters = bench.read_counters();
  tb_note("migration_write_traffic: longest write wait %llu cycles, longest read wait %llu cycles (bound %llu, "
          "WRITE_WAIT_TIMEOUT %u), DEMOTION %u PROMOTION %u ABORT %u SERVE %u INCOMPRESSIBLE %u PREEMPT %u, "
          "FREE_FRAMES at most %u",
          (unsigned long long)longest_write, (unsigned long long)longest_read, (unsigned long long)bound, write_wait,
          counters[MTC_CNT_DEMOTION], counters[MTC_CNT_PROMOTION], counters[MTC_CNT_ABORT], counters[MTC_CNT_SERVE],
          counters[MTC_CNT_INCOMPRESSIBLE], counters[MTC_CNT_PREEMPT], most_free);
  TB_CHECK(counters[MTC_CNT_CAPACITY] == 0, "CAPACITY %u", counters[MTC_CNT_CAPACITY]);
  TB_CHECK(counters[MTC_CNT_DEMOTION] > 0 && counters[MTC_CNT_PROMOTION] > 0,
           "migration did not run both ways (DEMOTION %u PROMOTION %u)", counters[MTC_CNT_DEMOTION],
           counters[MTC_CNT_PROMOTION]);
  expect_clean_log(bench, "migration_write_traffic");

  // Every page of the working set reads back whole
  for (unsigned i = 0; i < working; i++) bench.host.push(line_read(uint8_t(i & 15), order[i], 0, kLinesPerPage));
  bench.drain(400000);
  print_stats(bench, "migration_write_traffic");
  bench.audit();
}
