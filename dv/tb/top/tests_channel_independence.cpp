#include <algorithm>

#include "tests.h"

namespace {

constexpr unsigned kPages = 8;

void channel_setup(Bench& bench) {
  Layout& l = bench.model.layout;
  l.page_count = 64;
  l.frame_count = 48;
  bench.clear_table();
  preload_near_range(bench, 0, kPages);
  bench.start();
  full_speed_host(bench);

  // Warm the metadata cache
  for (unsigned page = 0; page < kPages; page++) bench.host.push(line_read(0, page, 63, 1));
  bench.drain();

  // Let the host put AWs on the bus past the write trackers, and AWs far ahead of their W beats
  bench.host.config.max_writes = 64;
  bench.host.config.max_w_ahead = 64;
}

// Every page has been read once, so a lookup hits and adds at most 6 cycles.
// An access then needs one near round trip (AR to the last R beat, or the last
// W beat to B) and a cycle for every beat on the host and near data channels.
// We allow a second round trip and 64 cycles for the pipelines, because the
// blocked traffic and the allocator share the near port.
uint64_t access_bound(const Bench& bench, unsigned beats) {
  return 2 * uint64_t(bench.near.config.latency_max) + 2 * beats + 64;
}

unsigned beats_of(const std::vector<HostTxnPtr>& txns) {
  unsigned beats = 0;
  for (auto& txn : txns) beats += txn->len + 1;
  return beats;
}

std::string describe(const HostTxn& txn) {
  char text[200];
  if (txn.write)
    snprintf(text, sizeof text, "write ID %#x page %#llx line %u, AW %s, %u of %u W beats taken, no B", txn.id,
             (unsigned long long)txn.page(), txn.first_line(), txn.accepted ? "accepted" : "not accepted",
             txn.beats_sent, txn.len + 1);
  else
    snprintf(text, sizeof text, "read ID %#x page %#llx line %u, AR %s, %u of %u R beats", txn.id,
             (unsigned long long)txn.page(), txn.first_line(), txn.accepted ? "accepted" : "not accepted",
             txn.beats_seen, txn.len + 1);
  return text;
}

// Steps until every transaction has completed, and fails once bound cycles have passed
void expect_done(Bench& bench, const std::vector<HostTxnPtr>& txns, uint64_t bound, const char* blocked) {
  uint64_t start = bench.cycle;
  for (;;) {
    auto open = std::find_if(txns.begin(), txns.end(), [](const HostTxnPtr& txn) { return !txn->done; });
    if (open == txns.end()) break;
    if (bench.cycle - start >= bound) {
      size_t count = size_t(std::count_if(txns.begin(), txns.end(), [](const HostTxnPtr& txn) { return !txn->done; }));
      tb_fail("%zu of %zu unrelated transactions not done %llu cycles after issue while %s (first open: %s)", count,
              txns.size(), (unsigned long long)bound, blocked, describe(**open).c_str());
    }
    bench.step();
  }
  uint64_t slowest = 0;
  for (auto& txn : txns) slowest = std::max(slowest, txn->done_cycle - start);
  tb_note("%zu unrelated transactions done within %llu cycles while %s (bound %llu)", txns.size(),
          (unsigned long long)slowest, blocked, (unsigned long long)bound);
}

enum class Block { kB, kR, kW };

// With +hold=0 every channel stays open, which gives the same traffic as a reference run
void hold(Bench& bench, Block block) {
  if (bench.args.num("hold", 1) == 0) return;
  if (block == Block::kB) bench.host.config.bready_percent = 0;
  if (block == Block::kR) bench.host.config.rready_percent = 0;
  if (block == Block::kW) bench.host.config.withhold_w = true;
}

const char* block_name(const Bench& bench, Block block) {
  if (bench.args.num("hold", 1) == 0) return "no channel is held";
  return block == Block::kB ? "BREADY is low" : block == Block::kR ? "RREADY is low" : "W beats are withheld";
}

void release_all(Bench& bench) {
  bench.host.config.bready_percent = 100;
  bench.host.config.rready_percent = 100;
  bench.host.config.withhold_w = false;
}

void check_all_done(const std::vector<HostTxnPtr>& txns, const char* what) {
  for (auto& txn : txns) TB_CHECK(txn->done, "%s: %s after release", what, describe(*txn).c_str());
}

// Reads every line of the given pages, which the model checks against all the writes
void read_back(Bench& bench, const std::vector<uint64_t>& pages) {
  for (uint64_t page : pages) bench.host.push(line_read(uint8_t(page), page, 0, 64));
  bench.drain();
}

}  // namespace

// 34 one-line writes to page 1 with BREADY held low, two more than there are
// write trackers. A read of NEAR page 5 must still complete.
TOP_TEST(channel_read_past_held_b) {
  channel_setup(bench);
  hold(bench, Block::kB);

  std::vector<HostTxnPtr> writes;
  for (unsigned line = 0; line < 34; line++) {
    writes.push_back(line_write(bench.rng, 1, 1, line, 1));
    bench.host.push(writes.back());
  }
  bench.run_until([&] { return writes[31]->accepted && writes[31]->beats_sent == 1; }, access_bound(bench, 64),
                  "32 writes to page 1 to be accepted with their W beats");
  bench.run(access_bound(bench, 32));
  unsigned accepted = unsigned(std::count_if(writes.begin(), writes.end(), [](auto& txn) { return txn->accepted; }));
  tb_note("channel_read_past_held_b: %u of 34 writes accepted", accepted);

  auto read = line_read(2, 5, 0, 1);
  bench.host.push(read);
  expect_done(bench, {read}, access_bound(bench, 1), block_name(bench, Block::kB));

  release_all(bench);
  bench.drain();
  check_all_done(writes, "write to page 1");
  read_back(bench, {1, 5});
  bench.audit();
  print_stats(bench, "channel_read_past_held_b");
}

// 33 AWs to page 1 with their W beats withheld, then a read of page 5. The
// read must complete before any W beat is given.
TOP_TEST(channel_read_past_missing_w) {
  channel_setup(bench);
  hold(bench, Block::kW);

  std::vector<HostTxnPtr> writes;
  for (unsigned line = 0; line < 33; line++) {
    writes.push_back(line_write(bench.rng, 1, 1, line, 1));
    bench.host.push(writes.back());
  }
  bench.run(access_bound(bench, 33));
  unsigned accepted = unsigned(std::count_if(writes.begin(), writes.end(), [](auto& txn) { return txn->accepted; }));
  tb_note("channel_read_past_missing_w: %u of 33 AWs accepted without W beats", accepted);

  auto read = line_read(2, 5, 0, 1);
  bench.host.push(read);
  expect_done(bench, {read}, access_bound(bench, 1), block_name(bench, Block::kW));

  release_all(bench);
  bench.drain();
  check_all_done(writes, "write to page 1");
  read_back(bench, {1, 5});
  bench.audit();
  print_stats(bench, "channel_read_past_missing_w");
}

// RREADY held low over a 64-line read of page 2, which takes every read slot,
// and a one-line read of page 3 that waits for slots. A one-line write to page
// 4 must still have its W beat taken and its B returned.
TOP_TEST(channel_write_past_held_r) {
  channel_setup(bench);
  hold(bench, Block::kR);

  auto whole = line_read(1, 2, 0, 64);
  auto single = line_read(2, 3, 0, 1);
  bench.host.push(whole);
  bench.host.push(single);
  bench.run_until([&] { return whole->accepted; }, access_bound(bench, 0), "the 64-line read of page 2 to be accepted");
  bench.run(access_bound(bench, 64));

  auto write = line_write(bench.rng, 3, 4, 0, 1);
  bench.host.push(write);
  expect_done(bench, {write}, access_bound(bench, 1), block_name(bench, Block::kR));

  release_all(bench);
  bench.drain();
  check_all_done({whole, single}, "read");
  read_back(bench, {2, 3, 4});
  bench.audit();
  print_stats(bench, "channel_write_past_held_r");
}

namespace {

struct Region {
  unsigned low, high;  // lines, high exclusive
};

// A burst inside lines [low, high) of a page: whole lines, or a narrow INCR within one line
HostTxnPtr confined_txn(Rng& rng, bool write, uint8_t id, uint64_t page, Region region, unsigned max_lines) {
  unsigned span = region.high - region.low;
  unsigned lines = 1 + rng.below(std::min(max_lines, span));
  unsigned first = region.low + rng.below(span - lines + 1);
  uint64_t addr = (page << 12) + 64 * first;
  unsigned len = lines - 1, size = 6;
  if (lines == 1 && rng.chance(30)) {
    size = rng.below(6);
    unsigned per_line = 64u >> size;
    unsigned beats = 1 + rng.below(per_line);
    len = beats - 1;
    addr += (uint64_t(rng.below(per_line - beats + 1)) << size);
  }
  return write ? make_write(id, addr, len, size, kIncr, rng, rng.chance(50)) : make_read(id, addr, len, size, kIncr);
}

bool shares_line(const HostTxn& a, const HostTxn& b) {
  if (a.page() != b.page()) return false;
  for (unsigned line : a.lines())
    for (unsigned other : b.lines())
      if (line == other) return true;
  return false;
}

struct MixCounts {
  unsigned rounds[3] = {};
  unsigned unrelated = 0, raw = 0, war = 0, waw = 0;
};

// Classifies every pair of transactions on a common line by acceptance order, a write first within a cycle
void count_hazards(const std::vector<HostTxnPtr>& txns, MixCounts& counts) {
  for (size_t a = 0; a < txns.size(); a++)
    for (size_t b = a + 1; b < txns.size(); b++) {
      const HostTxn* first = txns[a].get();
      const HostTxn* second = txns[b].get();
      if (!first->write && !second->write) continue;
      if (!shares_line(*first, *second)) continue;
      if (second->accept_cycle < first->accept_cycle || (second->accept_cycle == first->accept_cycle && second->write))
        std::swap(first, second);
      if (first->write && second->write)
        counts.waw++;
      else if (first->write)
        counts.raw++;
      else
        counts.war++;
    }
}

}  // namespace

// Rounds in which the host holds BREADY low, holds RREADY low or withholds W
// beats for a long random stretch. Blocked traffic uses one part of the lines
// of each page and the unrelated reads or writes the other part, each batch of
// which must complete while the channel stays blocked. Reads and writes that
// share lines with the blocked traffic are mixed in, and after the release the
// model checks that they kept acceptance order. With +keep_rule=1 the second
// batch goes before that traffic instead of after it, as the Interface
// specification (Ordering) asks of a host: a request that shares a line with a
// blocked one waits for it, and so do the later requests of its channel.
TOP_TEST(channel_independence_mix) {
  channel_setup(bench);
  Rng& rng = bench.rng;
  unsigned rounds = unsigned(bench.args.num("rounds", 40));
  bool keep_rule = bench.args.num("keep_rule", 0) != 0;
  MixCounts counts;

  // ID groups, kept apart so that the per-ID order never ties an unrelated transaction to a blocked one
  auto blocked_id = [&] { return uint8_t(rng.below(4)); };
  auto overlap_id = [&] { return uint8_t(4 + rng.below(4)); };
  auto unrelated_id = [&] { return uint8_t(8 + rng.below(4)); };

  for (unsigned round = 0; round < rounds; round++) {
    Block block = Block(rng.below(3));
    counts.rounds[unsigned(block)]++;

    // Split every page between blocked and unrelated lines
    std::vector<Region> held(kPages), spare(kPages);
    for (unsigned page = 0; page < kPages; page++) {
      unsigned split = rng.range(4, 60);
      bool low_held = rng.chance(50);
      held[page] = low_held ? Region{0, split} : Region{split, 64};
      spare[page] = low_held ? Region{split, 64} : Region{0, split};
    }

    // Blocked traffic, which takes every write tracker or read slot in some rounds
    hold(bench, block);
    bool reads = block == Block::kR;
    std::vector<HostTxnPtr> blocked;
    unsigned blocked_count = reads ? rng.range(1, 8) : rng.range(8, 40);
    for (unsigned i = 0; i < blocked_count; i++) {
      uint64_t page = rng.below(kPages);
      blocked.push_back(confined_txn(rng, !reads, blocked_id(), page, held[page], reads ? 32 : 4));
      bench.host.push(blocked.back());
    }
    bench.run(rng.range(200, 4000));

    // Unrelated batches write when R is blocked and read otherwise. The lines of
    // a batch of writes are kept apart, so that no write waits for another.
    auto unrelated_batch = [&] {
      bool write = block == Block::kR;
      std::vector<HostTxnPtr> batch;
      unsigned count = rng.range(1, 6);
      for (unsigned tries = 0; batch.size() < count && tries < 100; tries++) {
        uint64_t page = rng.below(kPages);
        auto txn = confined_txn(rng, write, unrelated_id(), page, spare[page], 6);
        if (write && std::any_of(batch.begin(), batch.end(), [&](auto& other) { return shares_line(*txn, *other); }))
          continue;
        batch.push_back(txn);
      }
      for (auto& txn : batch) bench.host.push(txn);
      expect_done(bench, batch, access_bound(bench, beats_of(batch)), block_name(bench, block));
      counts.unrelated += unsigned(batch.size());
    };
    unrelated_batch();
    if (keep_rule) unrelated_batch();

    // Overlapping traffic on lines of the blocked transactions. A read takes at most
    // 4 lines, so that these reads and a batch never need more than the 64 read slots.
    std::vector<HostTxnPtr> overlapping;
    unsigned overlap_count = rng.range(1, 4);
    for (unsigned i = 0; i < overlap_count; i++) {
      auto& target = *blocked[rng.below(unsigned(blocked.size()))];
      uint64_t page = target.page();
      auto lines = target.lines();
      unsigned line = lines[rng.below(unsigned(lines.size()))];
      unsigned first = std::max(held[page].low, line - std::min(line, rng.below(3)));
      Region around{first, std::min(held[page].high, first + 4)};
      bool write = rng.chance(block == Block::kR ? 70 : 30);
      auto txn = confined_txn(rng, write, overlap_id(), page, around, 4);
      if (!shares_line(*txn, target)) txn = confined_txn(rng, write, overlap_id(), page, Region{line, line + 1}, 1);
      overlapping.push_back(txn);
      bench.host.push(txn);

      // A read of the new write's lines behind it
      if (write && rng.chance(50)) {
        overlapping.push_back(make_read(overlap_id(), txn->addr, txn->len, txn->size, txn->burst));
        bench.host.push(overlapping.back());
      }
    }
    bench.run(rng.range(100, 4000));
    if (!keep_rule) unrelated_batch();

    release_all(bench);
    bench.drain(400000);
    check_all_done(blocked, "blocked transaction");
    check_all_done(overlapping, "overlapping transaction");
    blocked.insert(blocked.end(), overlapping.begin(), overlapping.end());
    count_hazards(blocked, counts);
    bench.run(rng.below(200));
  }

  std::vector<uint64_t> pages;
  for (uint64_t page = 0; page < kPages; page++) pages.push_back(page);
  read_back(bench, pages);
  tb_note("channel_independence_mix: %u rounds with BREADY low, %u with RREADY low, %u with W withheld, %u unrelated "
          "transactions, %u reads after a write, %u writes after a read and %u writes after a write on common lines",
          counts.rounds[0], counts.rounds[1], counts.rounds[2], counts.unrelated, counts.raw, counts.war, counts.waw);
  TB_CHECK(counts.raw > 0 && counts.war > 0, "the rounds made no read after a write or no write after a read");
  bench.audit();
  print_stats(bench, "channel_independence_mix");
}
