#include "mtc_regs.h"
#include "races.h"

namespace {

constexpr unsigned kCacheSets = 1024;

MemFault entry_fault(const Layout& layout, uint64_t page, MemFault::Kind kind, bool on_read, int count) {
  MemFault fault;
  fault.kind = kind;
  fault.on_read = on_read;
  fault.on_write = !on_read;
  fault.low = layout.entry_addr(page);
  fault.high = fault.low + 16;
  fault.count = count;
  return fault;
}

unsigned entry_bit_in_line(const Layout& layout, uint64_t page, unsigned bit) {
  return unsigned(layout.entry_addr(page) % 64) * 8 + bit;
}

// Near reads issued by the metadata unit
struct FillCounter {
  uint64_t fills = 0, write_backs = 0;
  void attach(Bench& bench) {
    bench.near.on_ar = [this](uint8_t id, uint64_t, unsigned) { fills += (id >> 6) == 0; };
    bench.near.on_aw = [this](uint8_t id, uint64_t, unsigned) { write_backs += (id >> 6) == 0; };
  }
};

void expect_log(const std::vector<Bench::LogEntry>& log, unsigned code, const std::set<uint64_t>& pages,
                const char* what) {
  std::set<uint64_t> seen;
  for (auto& entry : log)
    if (entry.code == code) seen.insert(entry.page);
  for (uint64_t page : pages)
    TB_CHECK(seen.count(page), "%s: no log entry with code %u for page %#llx", what, code, (unsigned long long)page);
}

}  // namespace

TOP_TEST(model_selftest) {
  // SECDED positions from the specification's examples
  Entry128 entry;
  entry.set(0, true);
  Entry128 coded = secded_encode(entry);
  TB_CHECK(coded.get(120, 7) == 3, "data bit 0 must sit at position 3");
  entry = Entry128{};
  entry.set(4, true);
  TB_CHECK(secded_encode(entry).get(120, 7) == 9, "data bit 4 must sit at position 9");
  entry = Entry128{};
  entry.set(119, true);
  TB_CHECK(secded_encode(entry).get(120, 7) == 127, "data bit 119 must sit at position 127");
  TB_CHECK(secded_encode(Entry128{}).lo == 0 && secded_encode(Entry128{}).hi == 0, "zero entry must be a codeword");

  // AXI beat addresses and lanes
  struct Example {
    uint64_t addr;
    unsigned len, size, burst;
    std::vector<uint64_t> addrs;
    std::vector<unsigned> lows;
  } examples[] = {
      {0x38, 3, 2, kWrap, {0x38, 0x3c, 0x30, 0x34}, {56, 60, 48, 52}},
      {0x1003, 2, 2, kIncr, {0x1003, 0x1004, 0x1008}, {3, 4, 8}},
      {0x10, 3, 3, kFixed, {0x10, 0x10, 0x10, 0x10}, {16, 16, 16, 16}},
      {0x80, 3, 6, kWrap, {0x80, 0xc0, 0x00, 0x40}, {0, 0, 0, 0}},
      {0x7c1, 1, 6, kIncr, {0x7c1, 0x800}, {1, 0}},
  };
  for (auto& example : examples) {
    auto txn = make_read(0, example.addr, example.len, example.size, example.burst);
    for (unsigned beat = 0; beat <= example.len; beat++) {
      TB_CHECK(txn->beats[beat].addr == example.addrs[beat] && txn->beats[beat].low == example.lows[beat],
               "burst at %#llx beat %u: address %#llx lane %u", (unsigned long long)example.addr, beat,
               (unsigned long long)txn->beats[beat].addr, txn->beats[beat].low);
    }
  }
  auto narrow = make_read(0, 0x1003, 2, 2, kIncr);
  TB_CHECK(narrow->beats[0].high == 3 && narrow->beats[1].high == 7, "narrow lanes");

  unsigned trials = 0;
  for (unsigned i = 0; i < 2000; i++) {
    EntryFields fields;
    fields.state = bench.rng.below(3);
    fields.frame = uint32_t(bench.rng.next() & 0x1ffffff);
    fields.sector = uint32_t(bench.rng.next() & 0x1fffffff);
    fields.size_class = bench.rng.below(8);
    fields.length = bench.rng.below(4096);
    fields.crc = uint32_t(bench.rng.next());
    Entry128 clean = encode_entry(fields);
    EntryFields back = unpack_fields(clean);
    TB_CHECK(back.frame == fields.frame && back.crc == fields.crc && back.length == fields.length, "field round trip");
    TB_CHECK(secded_decode(clean).kind == SecdedResult::kClean, "clean entry decodes with an error");
    unsigned a = bench.rng.below(128), b = (a + 1 + bench.rng.below(127)) % 128;
    Entry128 single = clean;
    single.flip(a);
    SecdedResult one = secded_decode(single);
    TB_CHECK(one.kind == SecdedResult::kCorrected && one.corrected.lo == clean.lo && one.corrected.hi == clean.hi,
             "single error at bit %u not corrected", a);
    Entry128 twice = single;
    twice.flip(b);
    TB_CHECK(secded_decode(twice).kind == SecdedResult::kDouble, "double error at bits %u and %u not detected", a, b);
    trials++;
  }
  tb_note("model_selftest: %u entries encoded, every single error corrected and every double error detected", trials);
}

// Pages over many sets: hits, misses, evictions and victim-buffer hits
TOP_TEST(meta_evict) {
  bench.clear_table();
  std::vector<uint64_t> pages;
  for (uint64_t way = 0; way < 8; way++)
    for (uint64_t set = 0; set < 96; set++) pages.push_back(set + 1024 * way);
  // A corrected entry is dirty, so every first eviction goes through the victim buffer
  for (uint64_t page : pages) {
    bench.preload_near(page, random_page(bench.rng));
    Entry128 entry = bench.read_raw_entry(page);
    entry.flip(bench.rng.below(128));
    bench.write_raw_entry(page, entry);
  }
  bench.start();
  FillCounter counter;
  counter.attach(bench);

  // Five pages of one set in a row, then the first again while its write-back may still be in flight
  for (uint64_t set = 0; set < 96; set++) {
    for (uint64_t way = 0; way < 5; way++) bench.host.push(line_write(bench.rng, uint8_t(way), set + 1024 * way, set % 64, 1));
    bench.host.push(line_read(7, set, set % 64, 1));
    bench.host.push(line_write(bench.rng, 8, set, (set + 1) % 64, 1));
  }
  bench.drain();
  uint64_t victim_fills = counter.fills, victim_write_backs = counter.write_backs;

  // Random traffic over eight pages per set
  TrafficOptions options;
  options.write_percent = 40;
  for (unsigned i = 0; i < 1200; i++) bench.host.push(random_txn(bench.rng, pages[bench.rng.below(unsigned(pages.size()))], options));
  bench.drain();

  // Every entry read at least once, so the flush leaves no corrupted copy in the table
  for (uint64_t page : pages) bench.host.push(line_read(9, page, 63, 1));
  bench.drain();
  auto counters = bench.read_counters();
  tb_note("meta_evict: %llu fills and %llu write-backs in the victim phase, %llu and %llu in all, META_CORR %u for %zu "
          "corrupted entries",
          (unsigned long long)victim_fills, (unsigned long long)victim_write_backs, (unsigned long long)counter.fills,
          (unsigned long long)counter.write_backs, counters[MTC_CNT_META_CORR], pages.size());
  TB_CHECK(counter.fills > pages.size(), "eight pages per set must miss more than once per page");
  TB_CHECK(victim_write_backs >= 96, "every set evicted a dirty entry, yet only %llu write-backs",
           (unsigned long long)victim_write_backs);
  TB_CHECK(counters[MTC_CNT_META_CORR] == pages.size(), "META_CORR %u for %zu corrupted entries: a fill overtook a "
           "write-back or a correction was lost", counters[MTC_CNT_META_CORR], pages.size());
  print_stats(bench, "meta_evict");
  bench.audit();
}

// Single-bit errors in stored entries and in fill data are corrected and counted, never logged
TOP_TEST(meta_ecc_single) {
  bench.clear_table();
  preload_near_range(bench, 0, 128);
  std::vector<uint64_t> pages;
  for (uint64_t page = 0; page < 64; page++) {
    Entry128 entry = bench.read_raw_entry(page);
    entry.flip(bench.rng.below(128));
    bench.write_raw_entry(page, entry);
    pages.push_back(page);
  }
  // Transient flips on fills, one page per table line so each flip lands on its own fill
  for (uint64_t page = 64; page < 128; page += 4) {
    pages.push_back(page);
    MemFault fault = entry_fault(bench.model.layout, page, MemFault::kFlip, true, 1);
    fault.flip_bit = entry_bit_in_line(bench.model.layout, page, bench.rng.below(128));
    bench.near.faults.push_back(fault);
  }
  bench.start();
  for (uint64_t page : pages) bench.host.push(line_read(uint8_t(page), page, 0, 64));
  bench.drain();
  for (size_t i = 0; i < pages.size(); i += 3) bench.host.push(line_write(bench.rng, 1, pages[i], 2, 3));
  bench.drain();
  auto counters = bench.read_counters();
  auto log = bench.pop_log();
  uint32_t irq = bench.apb_read(MTC_IRQ_STATUS);
  tb_note("meta_ecc_single: META_CORR %u, log entries %zu, IRQ_STATUS %#x", counters[MTC_CNT_META_CORR], log.size(),
          irq);
  TB_CHECK(counters[MTC_CNT_META_CORR] == 80, "META_CORR counter %u, expected 80", counters[MTC_CNT_META_CORR]);
  TB_CHECK(counters[MTC_CNT_META_UNCORR] == 0, "META_UNCORR counter %u", counters[MTC_CNT_META_UNCORR]);
  TB_CHECK(log.empty(), "corrected errors must not be logged (%zu entries, first code %u)", log.size(),
           log.empty() ? 0 : log[0].code);
  TB_CHECK(irq & MTC_IRQ_META_CORR, "META_CORR interrupt status not raised");
  TB_CHECK(bench.top->irq_o, "irq_o low with an enabled status bit set");
  bench.apb_write(MTC_IRQ_STATUS, MTC_IRQ_META_CORR);
  TB_CHECK(!(bench.apb_read(MTC_IRQ_STATUS) & MTC_IRQ_META_CORR), "IRQ_STATUS bit did not clear");
  print_stats(bench, "meta_ecc_single");
  // The corrected copies must have been written back
  bench.audit();
}

// Double-bit errors quarantine the page, with several reads waiting on the fill
TOP_TEST(meta_ecc_double) {
  bench.clear_table();
  preload_near_range(bench, 0, 48);
  std::map<uint64_t, unsigned> syndromes;
  for (uint64_t page = 16; page < 48; page++) {
    Entry128 entry = bench.read_raw_entry(page);
    unsigned a = bench.rng.below(128), b = (a + 1 + bench.rng.below(127)) % 128;
    entry.flip(a);
    entry.flip(b);
    bench.write_raw_entry(page, entry);
    syndromes[page] = secded_decode(entry).syndrome;
    bench.model.page(page).quarantined_since = 0;
  }
  bench.start();
  bench.host.config.valid_percent = 100;
  for (uint64_t page = 0; page < 48; page++)
    for (unsigned i = 0; i < 4; i++) bench.host.push(line_read(uint8_t(4 * page + i), page, 16 * i, 16));
  for (uint64_t page = 16; page < 48; page += 4) bench.host.push(line_write(bench.rng, 3, page, 0, 2));
  bench.drain();
  TB_CHECK(bench.model.stats.poisoned == 32 * 64, "expected %u poisoned beats, saw %llu", 32 * 64,
           (unsigned long long)bench.model.stats.poisoned);

  auto counters = bench.read_counters();
  auto log = bench.pop_log();
  tb_note("meta_ecc_double: META_UNCORR %u, %zu log entries", counters[MTC_CNT_META_UNCORR], log.size());
  TB_CHECK(counters[MTC_CNT_META_UNCORR] == 32, "META_UNCORR counter %u, expected 32", counters[MTC_CNT_META_UNCORR]);
  for (auto& entry : log) {
    TB_CHECK(entry.code == MTC_ERR_META_UNCORRECTED && entry.source == MTC_SRC_META, "log code %u source %u",
             entry.code, entry.source);
    TB_CHECK(syndromes.count(entry.page), "log entry for page %#llx, which had no error",
             (unsigned long long)entry.page);
    TB_CHECK((entry.syndrome & 0xff) == syndromes[entry.page], "page %#llx logged syndrome %#x, expected %#x",
             (unsigned long long)entry.page, entry.syndrome, syndromes[entry.page]);
    TB_CHECK(entry.quarantined, "log entry for page %#llx not marked quarantined", (unsigned long long)entry.page);
  }
  TB_CHECK(log.size() == 32, "expected 32 log entries, saw %zu", log.size());
  TB_CHECK(bench.apb_read(MTC_IRQ_STATUS) & MTC_IRQ_META_UNCORR, "META_UNCORR interrupt status not raised");
  print_stats(bench, "meta_ecc_double");
  bench.audit();
}

// A warm page with reads in flight loses its entry to eviction and refills with a double-bit error
TOP_TEST(meta_ecc_double_warm) {
  bench.clear_table();
  const uint64_t victim = 5;
  bench.preload_near(victim, random_page(bench.rng));
  for (uint64_t way = 1; way < 9; way++) bench.preload_near(victim + 1024 * way, random_page(bench.rng));
  bench.start();
  bench.host.push(line_read(0, victim, 0, 1));
  bench.drain();

  MemFault fault = entry_fault(bench.model.layout, victim, MemFault::kFlip, true, 1);
  fault.flip_bit = entry_bit_in_line(bench.model.layout, victim, 10);
  fault.flip_bit2 = entry_bit_in_line(bench.model.layout, victim, 77);
  bench.near.faults.push_back(fault);
  bench.model.page(victim).may_error = true;
  for (unsigned i = 0; i < 64; i++) {
    bench.host.push(line_read(uint8_t(i % 8), victim, i, 1));
    if (i % 8 == 0)
      for (uint64_t way = 1; way < 9; way++) bench.host.push(line_read(uint8_t(8 + way), victim + 1024 * way, i, 1));
  }
  bench.drain();
  for (unsigned i = 0; i < 4; i++) bench.host.push(line_read(20, victim, i, 1));
  bench.drain();
  bool hit = bench.near.faults[0].hits > 0;
  tb_note("meta_ecc_double_warm: refill with a double error %s, %llu poisoned beats", hit ? "happened" : "never happened",
          (unsigned long long)bench.model.stats.poisoned);
  TB_CHECK(hit, "the victim page was never evicted and refilled");
  TB_CHECK(bench.model.page(victim).quarantined_since != ~0ULL, "a double error did not quarantine the page");
  print_stats(bench, "meta_ecc_double_warm");
  bench.audit();
}

// Entries with valid check bits and impossible fields
TOP_TEST(meta_range) {
  bench.clear_table();
  preload_near_range(bench, 0, 4);
  const Layout& l = bench.model.layout;
  std::vector<EntryFields> bad;
  EntryFields near_frame;
  near_frame.state = kNear;
  near_frame.frame = uint32_t(l.frame_count);
  bad.push_back(near_frame);
  EntryFields far_class0;
  far_class0.state = kFar;
  far_class0.sector = uint32_t(l.class_sector_base[1]);
  far_class0.length = 100;
  bad.push_back(far_class0);
  EntryFields far_len0 = far_class0;
  far_len0.size_class = 1;
  far_len0.length = 0;
  bad.push_back(far_len0);
  EntryFields far_long = far_class0;
  far_long.size_class = 1;
  far_long.length = 513;
  bad.push_back(far_long);
  EntryFields far_misaligned = far_class0;
  far_misaligned.size_class = 3;
  far_misaligned.length = 1000;
  far_misaligned.sector = uint32_t(l.class_sector_base[3] + 1);
  bad.push_back(far_misaligned);
  EntryFields far_outside = far_misaligned;
  far_outside.sector = uint32_t(l.class_sector_base[3] + 3 * l.class_slot_count[3]);
  bad.push_back(far_outside);
  EntryFields far_other_class = far_misaligned;
  far_other_class.sector = uint32_t(l.class_sector_base[5]);
  bad.push_back(far_other_class);
  EntryFields reserved;
  reserved.state = kNear;
  reserved.frame = 1;
  reserved.reserved = 0x40;
  bad.push_back(reserved);
  std::set<uint64_t> pages;
  for (size_t i = 0; i < bad.size(); i++) {
    uint64_t page = 100 + i;
    bench.write_entry(page, bad[i]);
    bench.model.page(page).quarantined_since = 0;
    pages.insert(page);
  }
  bench.start();
  for (uint64_t page : pages) {
    bench.host.push(line_read(1, page, 0, 4));
    bench.host.push(line_write(bench.rng, 2, page, 0, 1));
  }
  bench.drain();
  TB_CHECK(bench.far.stats.reads == 0, "%llu far reads were sized from bad entries (+trace_far shows them)",
           (unsigned long long)bench.far.stats.reads);
  auto counters = bench.read_counters();
  auto log = bench.pop_log();
  expect_log(log, MTC_ERR_META_RANGE, pages, "meta_range");
  TB_CHECK(counters[MTC_CNT_META_UNCORR] == pages.size(), "META_UNCORR counter %u, expected %zu",
           counters[MTC_CNT_META_UNCORR], pages.size());
  print_stats(bench, "meta_range");
  bench.audit();
}

// A near SLVERR on a fill quarantines the page
TOP_TEST(meta_fill_slverr) {
  bench.clear_table();
  preload_near_range(bench, 0, 64);
  std::set<uint64_t> pages;
  for (uint64_t page = 32; page < 64; page += 4) {
    bench.near.faults.push_back(entry_fault(bench.model.layout, page, MemFault::kSlverr, true, 1));
    bench.model.page(page).quarantined_since = 0;
    pages.insert(page);
  }
  bench.start();
  for (uint64_t page = 0; page < 16; page++) bench.host.push(line_read(uint8_t(page), page, 0, 8));
  for (uint64_t page : pages) bench.host.push(line_read(uint8_t(page), page, 0, 8));
  bench.drain();
  auto counters = bench.read_counters();
  auto log = bench.pop_log();
  expect_log(log, MTC_ERR_META_FILL_SLVERR, pages, "meta_fill_slverr");
  TB_CHECK(counters[MTC_CNT_NEAR_SLVERR] == pages.size(), "NEAR_SLVERR counter %u, expected %zu",
           counters[MTC_CNT_NEAR_SLVERR], pages.size());
  TB_CHECK(bench.apb_read(MTC_IRQ_STATUS) & MTC_IRQ_NEAR_SLVERR, "NEAR_SLVERR interrupt status not raised");
  print_stats(bench, "meta_fill_slverr");
  bench.audit();
}

// A write-back that keeps failing takes its 4 KiB table block out of use
TOP_TEST(meta_wb_slverr) {
  bench.clear_table();
  const uint64_t page = 300;
  const uint64_t block_first = page & ~255ULL;
  preload_near_range(bench, block_first, 256);
  preload_near_range(bench, 1024, 4);
  // A corrected entry is marked dirty, so the flush must write it back
  Entry128 entry = bench.read_raw_entry(page);
  entry.flip(40);
  bench.write_raw_entry(page, entry);
  bench.start();
  bench.host.push(line_write(bench.rng, 1, page, 0, 1));
  bench.host.push(line_read(2, 1024, 0, 4));
  bench.drain();
  bench.near.faults.push_back(entry_fault(bench.model.layout, page, MemFault::kSlverr, false, -1));
  for (uint64_t other = block_first; other < block_first + 256; other++) bench.model.page(other).may_error = true;
  uint32_t status = bench.command(MTC_OP_FLUSH);
  uint64_t failed = bench.near.faults[0].hits;
  tb_note("meta_wb_slverr: FLUSH status %#x after %llu failed write-backs", status, (unsigned long long)failed);
  TB_CHECK(failed >= 4, "write-back was tried %llu times, expected at least 4", (unsigned long long)failed);
  auto log = bench.pop_log();
  expect_log(log, MTC_ERR_META_WB_SLVERR, {page}, "meta_wb_slverr");

  // Pages of that block now fail, other pages still work
  bench.model.page(page).quarantined_since = bench.cycle;
  bench.model.page(block_first + 7).quarantined_since = bench.cycle;
  bench.host.push(line_read(3, page, 0, 2));
  bench.host.push(line_read(4, block_first + 7, 0, 2));
  bench.host.push(line_write(bench.rng, 5, block_first + 7, 0, 1));
  bench.host.push(line_read(6, 1024, 0, 64));
  bench.drain();
  print_stats(bench, "meta_wb_slverr");
  bench.audit(false);
}

// Reads, writes, fills and evictions of one cache set in consecutive cycles, then the flags in the table
TOP_TEST(flags_same_set) {
  Layout& l = bench.model.layout;
  l.page_count = 8 * kCacheSets;
  bench.clear_table();
  preload_near_range(bench, 0, 2);

  // Eight pages in each of two neighbouring sets, twice the ways of a set
  struct Tracked {
    uint64_t page;
    bool near, incompressible, referenced;
    bool written = false, accessed = false;
  };
  std::vector<Tracked> pages;
  for (uint64_t set : {3, 4})
    for (uint64_t k = 0; k < 8; k++) {
      Tracked tracked{set + kCacheSets * k, k != 7, bench.rng.chance(50), bench.rng.chance(50)};
      if (tracked.near) {
        bench.preload_near(tracked.page, random_page(bench.rng));
        EntryFields fields = unpack_fields(bench.read_raw_entry(tracked.page));
        fields.incompressible = tracked.incompressible;
        fields.referenced = tracked.referenced;
        bench.write_entry(tracked.page, fields);
      } else {
        bench.preload_zero(tracked.page);
        tracked.incompressible = tracked.referenced = false;
      }
      pages.push_back(tracked);
    }
  bench.near.config.latency_min = 2;
  bench.near.config.latency_max = 14;
  bench.near.config.ready_percent = 100;
  bench.start();
  full_speed_host(bench);

  auto check_table = [&](const char* when) {
    uint32_t status = bench.command(MTC_OP_FLUSH);
    TB_CHECK(!(status & MTC_CMD_STATUS_ERROR), "FLUSH ended with an error (CMD_STATUS %#x)", status);
    unsigned set_bits = 0;
    for (auto& tracked : pages) {
      SecdedResult decoded = secded_decode(bench.read_raw_entry(tracked.page));
      TB_CHECK(decoded.kind == SecdedResult::kClean, "%s: page %#llx entry has syndrome %#x", when,
               (unsigned long long)tracked.page, decoded.syndrome);
      EntryFields f = unpack_fields(decoded.corrected);
      bool near = tracked.near || tracked.written;
      TB_CHECK(f.state == (near ? kNear : kZero), "%s: page %#llx is %s", when, (unsigned long long)tracked.page,
               state_name(f.state));
      bool incompressible = tracked.incompressible && !tracked.written;
      TB_CHECK(f.incompressible == incompressible, "%s: page %#llx has incompressible %d, expected %d (initially %d, "
               "%s)",
               when, (unsigned long long)tracked.page, f.incompressible, incompressible, tracked.incompressible,
               tracked.written ? "written" : "never written");
      if (near) {
        bool referenced = tracked.referenced || tracked.accessed;
        TB_CHECK(f.referenced == referenced, "%s: page %#llx has referenced %d, expected %d (initially %d, %s)", when,
                 (unsigned long long)tracked.page, f.referenced, referenced, tracked.referenced,
                 tracked.accessed ? "accessed" : "never accessed");
      }
      set_bits += f.incompressible + f.referenced;
    }
    tb_note("flags_same_set: %s: flags of %zu pages match, %u bits set", when, pages.size(), set_bits);
  };

  // Bursts of single-line requests accepted back to back, so lookups of one set follow each other cycle by cycle
  const unsigned rounds = unsigned(bench.args.num("rounds", 24));
  unsigned reads = 0, writes = 0;
  for (unsigned round = 0; round < rounds; round++) {
    std::vector<std::pair<size_t, HostTxnPtr>> batch;
    unsigned count = bench.rng.range(4, 24);
    for (unsigned i = 0; i < count; i++) {
      size_t pick = bench.rng.below(unsigned(pages.size()));
      auto& tracked = pages[pick];
      bool write = bench.rng.chance(25) || (round == rounds - 1 && i < 2);
      uint8_t id = uint8_t(bench.rng.below(32));
      unsigned line = bench.rng.below(64);
      auto txn = write ? line_write(bench.rng, id, tracked.page, line, 1) : line_read(id, tracked.page, line, 1);
      batch.emplace_back(pick, txn);
      bench.host.push(txn);
      write ? writes++ : reads++;
    }
    bench.drain();
    for (auto& [pick, txn] : batch) {
      TB_CHECK(txn->write ? txn->bresp == kOkay : txn->poisoned_beats() == 0, "request to page %#llx failed",
               (unsigned long long)pages[pick].page);
      pages[pick].accessed = true;
      if (txn->write) pages[pick].written = true;
    }
    if (round % 8 == 7) check_table(("round " + std::to_string(round + 1)).c_str());
  }
  tb_note("flags_same_set: %u reads and %u writes of 16 pages in sets 3 and 4", reads, writes);

  // QUARANTINE of NEAR pages while other pages of the same set are read, then RELEASE
  std::vector<size_t> targets;
  for (size_t i = 0; i < 8 && targets.size() < 2; i++)
    if (pages[i].near || pages[i].written) targets.push_back(i);
  TB_CHECK(targets.size() == 2, "fewer than two NEAR pages in set 3");
  uint32_t frames[2];
  for (unsigned i = 0; i < 2; i++) frames[i] = unpack_fields(bench.read_raw_entry(pages[targets[i]].page)).frame;
  uint32_t free_before = bench.apb_read(MTC_FREE_FRAMES);
  for (size_t i = 2; i < 8; i++) {
    bench.host.push(line_read(uint8_t(i), pages[i].page, 5, 1));
    pages[i].accessed = true;
  }
  for (unsigned i = 0; i < 2; i++) {
    uint64_t page = pages[targets[i]].page;
    bench.model.page(page).may_error = true;
    bench.model.page(page).quarantine_on_error = false;
    bench.apb_write(MTC_CMD_PAGE, uint32_t(page));
    bench.apb_write(MTC_CMD, MTC_OP_QUARANTINE);
    bench.host.push(line_read(uint8_t(40 + i), pages[(i + 3) % 8].page, 9, 1));
    bench.run_until([&] { return !(bench.apb_read(MTC_CMD_STATUS) & MTC_CMD_STATUS_BUSY); }, 20000,
                    "QUARANTINE to finish");
    bench.model.page(page).quarantined_since = bench.cycle;
  }
  bench.drain();
  uint32_t status = bench.command(MTC_OP_FLUSH);
  TB_CHECK(!(status & MTC_CMD_STATUS_ERROR), "FLUSH ended with an error (CMD_STATUS %#x)", status);
  for (unsigned i = 0; i < 2; i++) {
    uint64_t page = pages[targets[i]].page;
    EntryFields f = unpack_fields(bench.read_raw_entry(page));
    TB_CHECK(f.state == kQuarantined && f.incompressible && f.frame == frames[i], "quarantined NEAR page %#llx reads "
             "%s with incompressible %d and frame %u, expected its frame %u to stay valid",
             (unsigned long long)page, state_name(f.state), f.incompressible, f.frame, frames[i]);
  }
  for (unsigned i = 0; i < 2; i++) {
    uint64_t page = pages[targets[i]].page;
    status = bench.command(MTC_OP_RELEASE, page);
    TB_CHECK(!(status & MTC_CMD_STATUS_ERROR), "RELEASE of page %#llx ended with CMD_STATUS %#x",
             (unsigned long long)page, status);
    bench.model.release(page, bench.cycle);
    pages[targets[i]] = Tracked{page, false, false, false};
  }
  bench.run_until([&] { return bench.apb_read(MTC_FREE_FRAMES) >= free_before + 2; }, 20000,
                  "the two released frames to return");
  bench.run(500);
  uint32_t free_after = bench.apb_read(MTC_FREE_FRAMES);
  TB_CHECK(free_after == free_before + 2, "FREE_FRAMES went from %u to %u after releasing two NEAR pages",
           free_before, free_after);
  check_table("after QUARANTINE and RELEASE");
  expect_log_codes(bench, "flags_same_set", {});
  print_stats(bench, "flags_same_set");
  bench.audit();
}

// INIT after traffic has left dirty entries in every way of the low sets. Nothing cached before the INIT may
// come back, neither to back-to-back lookups of neighbouring sets nor to the flush.
TOP_TEST(init_after_traffic) {
  Layout& l = bench.model.layout;
  l.page_count = 4096;
  l.frame_count = 1024;
  bench.clear_table();
  bench.start();
  full_speed_host(bench);

  // Zero fills in two ways of sets 0 to 127, and clean ZERO entries in a third
  const uint64_t span = bench.args.num("span", 128);
  for (uint64_t page = 0; page < span; page++) {
    bench.host.push(line_write(bench.rng, uint8_t(page & 15), page, unsigned(page % 64), 1));
    bench.host.push(line_write(bench.rng, uint8_t(page & 15), 1024 + page, unsigned((page + 7) % 64), 1));
    bench.host.push(line_read(uint8_t(page & 15), 2048 + page, 0, 1));
  }
  bench.drain(400000);

  bench.enable(false);
  uint32_t status = bench.command(MTC_OP_INIT, 0, 400000);
  TB_CHECK(!(status & MTC_CMD_STATUS_ERROR), "INIT ended with an error (CMD_STATUS %#x)", status);
  bench.model.forget_history();

  // A flush before any lookup must find nothing dirty
  status = bench.command(MTC_OP_FLUSH);
  TB_CHECK(!(status & MTC_CMD_STATUS_ERROR), "FLUSH after INIT ended with an error (CMD_STATUS %#x)", status);
  for (uint64_t page = 0; page < l.page_count; page++) {
    Entry128 raw = bench.read_raw_entry(page);
    TB_CHECK(raw.lo == 0 && raw.hi == 0, "page %llu has a nonzero table entry after INIT and FLUSH",
             (unsigned long long)page);
  }
  bench.enable(true);
  bench.run(20);

  // Neighbouring sets of one flag word, back to back, in each of the written ways
  for (uint64_t base : {uint64_t(0), uint64_t(1024), uint64_t(8), uint64_t(1032)})
    for (uint64_t page = base; page < base + 8; page++) bench.host.push(line_read(uint8_t(page & 15), page, 0, 64));
  bench.drain();
  for (uint64_t page = 16; page < 24; page++) {
    bench.host.push(line_write(bench.rng, uint8_t(page & 15), page, unsigned(page), 2));
    bench.host.push(line_read(uint8_t(page & 15), page + 1, 0, 4));
  }
  bench.drain();

  // Flush and compare the whole table, then read every page touched before the INIT
  bench.audit();
  for (uint64_t page = 0; page < span; page++) {
    bench.host.push(line_read(uint8_t(page & 15), page, unsigned(page % 64), 1));
    bench.host.push(line_read(uint8_t(page & 15), 1024 + page, unsigned((page + 7) % 64), 1));
  }
  bench.drain(200000);
  bench.audit();
  auto counters = bench.read_counters();
  TB_CHECK(counters[MTC_CNT_META_UNCORR] == 0 && counters[MTC_CNT_ALLOC_FAULT] == 0, "META_UNCORR %u ALLOC_FAULT %u",
           counters[MTC_CNT_META_UNCORR], counters[MTC_CNT_ALLOC_FAULT]);
  print_stats(bench, "init_after_traffic");
}

// Write-backs fail for good in two table blocks far apart. Only the pages of those two blocks may read as
// QUARANTINED afterwards, and the blocks between them must go on working.
TOP_TEST(meta_wb_failed_blocks_apart) {
  Layout& l = bench.model.layout;
  l.page_count = 4096;
  l.frame_count = 64;
  if (bench.args.num("high_table", 0)) l.table_base = 0x0FFFF8000ULL;
  bench.clear_table();
  const uint64_t first_block = bench.args.num("first_block", 1), second_block = bench.args.num("second_block", 10);
  const std::vector<uint64_t> failing = {first_block * 256 + 3, second_block * 256 + 9};
  std::vector<uint64_t> healthy;
  for (uint64_t block : {uint64_t(0), first_block + 1, (first_block + second_block) / 2, second_block - 1,
                         second_block + 1})
    healthy.push_back(block * 256 + 5);
  for (uint64_t page : failing) bench.preload_near(page, random_page(bench.rng));
  for (uint64_t page : healthy) bench.preload_near(page, random_page(bench.rng));
  bench.start();

  // Dirty entries for the two failing pages, then their write-backs answer SLVERR for good
  for (uint64_t page : failing) bench.host.push(line_write(bench.rng, 1, page, 0, 1));
  bench.drain();
  for (uint64_t page : failing) {
    MemFault fault;
    fault.kind = MemFault::kSlverr;
    fault.on_read = false;
    fault.on_write = true;
    fault.low = l.entry_addr(page);
    fault.high = fault.low + 16;
    bench.near.faults.push_back(fault);
  }
  for (uint64_t page : failing)
    for (uint64_t other = page & ~255ULL; other < (page & ~255ULL) + 256; other++) bench.model.page(other).may_error = true;
  uint32_t status = bench.command(MTC_OP_FLUSH);
  std::set<uint64_t> logged;
  for (auto& entry : bench.pop_log()) {
    tb_note("meta_wb_failed_blocks_apart: log code %u page %#llx", entry.code, (unsigned long long)entry.page);
    TB_CHECK(entry.code == MTC_ERR_META_WB_SLVERR, "unexpected log code %u", entry.code);
    logged.insert(entry.page);
  }
  tb_note("meta_wb_failed_blocks_apart: FLUSH status %#x, write-back failures %d and %d", status,
          bench.near.faults[0].hits, bench.near.faults[1].hits);
  for (uint64_t page : failing)
    TB_CHECK(logged.count(page), "no ErrMetaWbSlverr report for page %llu", (unsigned long long)page);

  // Pages of the healthy blocks, none of them cached yet, read and write as before
  for (uint64_t page : healthy) {
    bench.host.push(line_read(2, page, 0, 64));
    bench.host.push(line_write(bench.rng, 3, page, 9, 1));
  }
  bench.drain();
  for (uint64_t page : failing) bench.model.page(page).quarantined_since = bench.cycle;
  for (uint64_t page : failing) bench.host.push(line_read(4, page, 0, 1));
  bench.drain();
  std::string text;
  for (uint64_t page : healthy) text += " " + std::to_string(page);
  tb_note("meta_wb_failed_blocks_apart: failed blocks %llu and %llu, healthy pages read back:%s",
          (unsigned long long)first_block, (unsigned long long)second_block, text.c_str());
  bench.near.faults.clear();
  print_stats(bench, "meta_wb_failed_blocks_apart");
}
