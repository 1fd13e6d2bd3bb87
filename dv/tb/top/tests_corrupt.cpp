#include <lz4.h>

#include <algorithm>

#include "corrupt_runs.h"
#include "mtc_regs.h"

namespace {

constexpr unsigned kSourceMeta = 0;
constexpr unsigned kSourceHost = 1;
constexpr unsigned kSourceMigrate = 3;

unsigned source_of(uint8_t id) { return id >> 6; }

bool format_code(unsigned code) {
  return code >= MTC_ERR_FMT_ZERO_OFFSET && code <= MTC_ERR_FMT_SHORT;
}

bool same_entry(const Entry128& a, const Entry128& b) { return a.lo == b.lo && a.hi == b.hi; }

const char* kDamageNames[] = {"single-bit", "double-bit", "range"};

const char* kFarNames[] = {"bit flip", "SLVERR mid-burst", "SLVERR on the last beat"};

std::vector<std::shared_ptr<PageBytes>> compressible(unsigned count) {
  std::vector<std::shared_ptr<PageBytes>> pages;
  for (auto& page : corpus_pages()) {
    if (page.kind != PageClass::Elf && page.kind != PageClass::Python) continue;
    std::vector<char> out(LZ4_compressBound(4096));
    int length = LZ4_compress_default(reinterpret_cast<const char*>(page.bytes.data()), out.data(), 4096,
                                      int(out.size()));
    if (length > 0 && length <= int(kStreamMax)) pages.push_back(std::make_shared<PageBytes>(page.bytes));
  }
  TB_CHECK(!pages.empty(), "corpus has no compressible page");
  std::vector<std::shared_ptr<PageBytes>> picked;
  for (unsigned i = 0; i < count; i++) picked.push_back(pages[i % pages.size()]);
  return picked;
}

}  // namespace

void CorruptionRun::setup() {
  bench.clear_table();
  auto contents = compressible(140);
  unsigned next_content = 0;
  auto content = [&] { return contents[next_content++ % contents.size()]; };

  for (uint64_t page = 0; page < 32; page++) {
    frame_owner[bench.preload_near(page, random_page(bench.rng))] = page;
    host_slverr_pages.push_back(page);
  }
  for (uint64_t page = 64; page < 112; page++) {
    bench.preload_near(page, content());
    churn_pages.push_back(page);
  }
  for (uint64_t page = 128; page < 160; page++) {
    bench.preload_zero(page);
    zero_pages.push_back(page);
  }
  for (uint64_t page = 192; page < 216; page++) {
    bench.preload_far(page, content(), page % 3 == 0);
    far_pages.push_back(page);
  }

  // Far pages whose stored beats fail: 24 always, 8 once
  for (uint64_t page = 256; page < 288; page++) {
    auto loaded = bench.preload_far(page, content());
    unsigned beats = unsigned((loaded.stream.size() + 31) / 32);
    FarFault fault;
    fault.page = page;
    fault.kind = FarFault::Kind((page - 256) % 3);
    if (fault.kind == FarFault::kSlverrMiddle && beats < 3) fault.kind = FarFault::kSlverrLast;
    unsigned beat = fault.kind == FarFault::kSlverrLast     ? beats - 1
                    : fault.kind == FarFault::kSlverrMiddle ? 1 + bench.rng.below(beats - 2)
                                                            : bench.rng.below(beats);
    fault.beat_addr = uint64_t(loaded.sector) * kSectorBytes + 32 * beat;
    unsigned bytes_in_beat = std::min<unsigned>(32, unsigned(loaded.stream.size()) - 32 * beat);
    fault.bit = bench.rng.below(8 * bytes_in_beat);
    fault.persistent = page < 280;
    auto& info = bench.model.page(page);
    if (fault.persistent) {
      info.quarantined_since = 0;
    } else {
      info.may_error = true;
      info.quarantine_on_error = true;
    }
    far_faults.push_back(fault);
    far_fault_pages.push_back(page);
  }

  // Entry damage stays inside whole table lines of its own, so a line-mate can take any blame
  for (uint64_t page = 1024; page < 1152; page++) {
    switch (page % 4) {
      case 0:
      case 1: bench.preload_near(page, content()); break;
      case 2: bench.preload_far(page, content()); break;
      default: bench.preload_zero(page); break;
    }
    auto& info = bench.model.page(page);
    info.may_error = true;
    info.quarantine_on_error = true;
    entry_pages.push_back(page);
    entry_page_set.insert(page);
  }
  for (unsigned i = 0; i < 24; i++) damage_entry(entry_pages[bench.rng.below(unsigned(entry_pages.size()))], true);

  for (auto* group : {&host_slverr_pages, &churn_pages, &zero_pages, &far_pages, &far_fault_pages, &entry_pages})
    traffic_pool.insert(traffic_pool.end(), group->begin(), group->end());
}

void CorruptionRun::damage_entry(uint64_t page, bool before_start) {
  if (stored_damage_pages.count(page)) return;
  Entry128 current = bench.read_raw_entry(page);
  if (secded_decode(current).kind != SecdedResult::kClean) return;

  EntryDamage damage;
  damage.page = page;
  damage.before_start = before_start;
  damage.kind = EntryDamage::Kind(bench.rng.below(3));
  Entry128 bad = current;
  if (damage.kind == EntryDamage::kSingle) {
    bad.flip(bench.rng.below(128));
  } else if (damage.kind == EntryDamage::kDouble) {
    unsigned a = bench.rng.below(128), b = (a + 1 + bench.rng.below(127)) % 128;
    bad.flip(a);
    bad.flip(b);
  } else {
    // A valid codeword whose fields fail the fill checks
    EntryFields fields = unpack_fields(current);
    switch (bench.rng.below(5)) {
      case 0:
        fields.state = kNear;
        fields.frame = uint32_t(layout.frame_count + bench.rng.below(4096));
        break;
      case 1: fields.reserved = 1u << bench.rng.below(15); break;
      case 2:
        fields.state = kFar;
        fields.size_class = 0;
        fields.length = 1 + bench.rng.below(512);
        break;
      case 3:
        fields.state = kFar;
        fields.size_class = 1 + bench.rng.below(7);
        fields.length = std::min(4095u, 512 * fields.size_class + 1 + bench.rng.below(64));
        fields.sector = uint32_t(layout.class_sector_base[fields.size_class]);
        break;
      default:
        fields.state = kFar;
        fields.size_class = 2 + bench.rng.below(6);
        fields.length = 100;
        fields.sector = uint32_t(layout.class_sector_base[fields.size_class] + 1);
        break;
    }
    bad = encode_entry(fields);
  }
  damage.bytes = bad;
  damage.syndrome = secded_decode(bad).syndrome;
  bench.write_raw_entry(page, bad);
  if (trace) tb_note("%llu corrupt: %s damage stored in the entry of page %#llx", (unsigned long long)bench.cycle, kDamageNames[damage.kind], (unsigned long long)page);
  damages.push_back(damage);
  stored_damage_pages.insert(page);
}

void CorruptionRun::arm_fill_slverr() {
  uint64_t line = line_of_page(entry_pages[bench.rng.below(unsigned(entry_pages.size()))]);
  armed_fill_slverr.emplace(line, bench.cycle);
}

unsigned CorruptionRun::waiting_reads(uint64_t page) const {
  unsigned waiting = 0;
  for (auto it = txns.rbegin(); it != txns.rend() && it - txns.rbegin() < 400; ++it)
    waiting += !(*it)->write && (*it)->page() == page && (*it)->accepted && !(*it)->done;
  return waiting;
}

void CorruptionRun::near_beat(uint8_t id, uint64_t addr, std::vector<uint8_t>& data, unsigned& resp) {
  uint64_t table_end = layout.table_base + 16 * layout.page_count;
  if (source_of(id) == kSourceMeta && addr >= layout.table_base && addr < table_end) {
    if (resp != kOkay) return;
    auto armed = armed_fill_slverr.find(addr);
    if (injecting && armed != armed_fill_slverr.end()) {
      resp = kSlverr;
      if (trace) tb_note("%llu corrupt: SLVERR on the fill of table line %#llx", (unsigned long long)bench.cycle, (unsigned long long)addr);
      fired_fill_slverr[addr]++;
      armed_fill_slverr.erase(armed);
      return;
    }
    uint64_t first = first_page_of_line(addr);
    for (auto& damage : damages) {
      if (!damage.stored || damage.delivered || damage.page < first || damage.page >= first + 4) continue;
      Entry128 carried = Entry128::from_bytes(data.data() + 16 * (damage.page - first));
      if (!same_entry(carried, damage.bytes)) continue;
      damage.delivered = true;
      damage.reads_waiting = waiting_reads(damage.page);
    }

    // A flip in flight on one clean entry of an entry-damage line
    if (injecting && entry_page_set.count(first) && bench.rng.below(1000) < fill_flip_rate) {
      uint64_t page = first + bench.rng.below(4);
      uint8_t* bytes = data.data() + 16 * (page - first);
      Entry128 carried = Entry128::from_bytes(bytes);
      if (stored_damage_pages.count(page) || secded_decode(carried).kind != SecdedResult::kClean) return;
      EntryDamage damage;
      damage.page = page;
      damage.stored = false;
      damage.delivered = true;
      damage.kind = bench.rng.chance(50) ? EntryDamage::kSingle : EntryDamage::kDouble;
      unsigned a = bench.rng.below(128), b = (a + 1 + bench.rng.below(127)) % 128;
      carried.flip(a);
      if (damage.kind == EntryDamage::kDouble) carried.flip(b);
      carried.to_bytes(bytes);
      if (trace)
        tb_note("%llu corrupt: %s flip in the fill of page %#llx", (unsigned long long)bench.cycle,
                kDamageNames[damage.kind], (unsigned long long)page);
      damage.bytes = carried;
      damage.syndrome = secded_decode(carried).syndrome;
      damage.reads_waiting = waiting_reads(page);
      damages.push_back(damage);
    }
    return;
  }

  uint64_t frames_end = layout.frame_base + 4096 * layout.frame_count;
  if (!injecting || resp != kOkay || addr < layout.frame_base || addr >= frames_end) return;
  uint64_t frame = (addr - layout.frame_base) / 4096;
  if (source_of(id) == kSourceHost) {
    auto owner = frame_owner.find(frame);
    if (owner == frame_owner.end() || bench.rng.below(1000) >= host_slverr_rate) return;
    resp = kSlverr;
    if (trace) tb_note("%llu corrupt: SLVERR on a host read of page %#llx line %u", (unsigned long long)bench.cycle, (unsigned long long)owner->second, unsigned((addr >> 6) & 63));
    host_slverr_by_page[owner->second]++;
    bench.model.page(owner->second).may_poison_lines.insert(unsigned((addr >> 6) & 63));
  } else if (source_of(id) == kSourceMigrate && addr % 4096 == 0) {
    // Line 0 is read once per demotion, so each injection fails its own job
    if (bench.rng.below(1000) >= migrate_slverr_rate) return;
    resp = kSlverr;
    if (trace) tb_note("%llu corrupt: SLVERR on a demotion read of frame %llu", (unsigned long long)bench.cycle, (unsigned long long)frame);
    migrate_slverr++;
  }
}

void CorruptionRun::far_beat(uint64_t addr, std::vector<uint8_t>& data, unsigned& resp) {
  for (auto& fault : far_faults) {
    if (fault.beat_addr != addr || (!fault.persistent && fault.hits)) continue;
    fault.hits++;
    if (trace) tb_note("%llu corrupt: far %s on page %#llx", (unsigned long long)bench.cycle, kFarNames[fault.kind], (unsigned long long)fault.page);
    if (fault.kind == FarFault::kFlip)
      data[fault.bit / 8] ^= uint8_t(1u << (fault.bit % 8));
    else
      resp = kSlverr;
  }
}

void CorruptionRun::attach() {
  bench.near.on_read_beat = [this](uint8_t id, uint64_t addr, bool, std::vector<uint8_t>& data, unsigned& resp) {
    near_beat(id, addr, data, resp);
  };
  bench.near.on_ar = [this](uint8_t id, uint64_t addr, unsigned) { near_open[addr] = {id, bench.cycle}; };
  bench.near.on_aw = [this](uint8_t id, uint64_t addr, unsigned) { near_open[addr] = {id, bench.cycle}; };
  bench.near.on_last_r = [this](uint8_t, uint64_t addr, unsigned) { near_open.erase(addr); };
  bench.near.on_write_done = [this](uint64_t addr, unsigned) { near_open.erase(addr); };
  bench.injected_entry = [this](uint64_t page, const Entry128& entry) {
    for (auto& damage : damages)
      if (damage.stored && damage.page == page && same_entry(entry, damage.bytes)) return true;
    return false;
  };
  bench.far.on_read_beat = [this](uint8_t, uint64_t addr, bool, std::vector<uint8_t>& data, unsigned& resp) {
    far_beat(addr, data, resp);
  };
}

void CorruptionRun::traffic_round(unsigned count) {
  TrafficOptions options;
  options.write_percent = 35;
  options.ids = 32;
  for (unsigned i = 0; i < count; i++) {
    // Several reads of one page waiting on the same fill
    if (bench.rng.chance(15)) {
      uint64_t page = entry_pages[bench.rng.below(unsigned(entry_pages.size()))];
      unsigned reads = 3 + bench.rng.below(6);
      for (unsigned r = 0; r < reads; r++) {
        txns.push_back(line_read(uint8_t(40 + r), page, bench.rng.below(56), 1 + bench.rng.below(8)));
        bench.host.push(txns.back());
      }
      continue;
    }
    txns.push_back(random_txn(bench.rng, traffic_pool[bench.rng.below(unsigned(traffic_pool.size()))], options));
    bench.host.push(txns.back());
  }
}

// Drain, naming the transactions still open when the host port stops answering
void CorruptionRun::settle() {
  const uint64_t quiet = 20000;
  bench.watchdog_cycles = ~0ULL >> 1;
  bench.host.last_progress = bench.cycle;
  while (!bench.host.idle()) {
    if (bench.cycle - bench.host.last_progress > quiet) {
      for (auto& txn : txns)
        if (txn->accepted && !txn->done)
          tb_note("open %s ID %#x addr %#llx (page %#llx) len %u size %u burst %u, accepted at cycle %llu",
                  txn->write ? "write" : "read", txn->id, (unsigned long long)txn->addr,
                  (unsigned long long)txn->page(), txn->len, txn->size, txn->burst,
                  (unsigned long long)txn->accept_cycle);
      std::set<uint64_t> stuck_pages;
      for (auto& txn : txns)
        if (txn->accepted && !txn->done) stuck_pages.insert(txn->page());
      for (auto& txn : txns)
        if (stuck_pages.count(txn->page()) && txn->done)
          tb_note("earlier %s ID %#x addr %#llx len %u, accepted at %llu, done at %llu, response %u, %u poisoned",
                  txn->write ? "write" : "read", txn->id, (unsigned long long)txn->addr, txn->len,
                  (unsigned long long)txn->accept_cycle, (unsigned long long)txn->done_cycle,
                  txn->write ? txn->bresp : 0, txn->write ? 0 : txn->poisoned_beats());
      for (auto& [addr, open] : near_open)
        tb_note("open near burst ID %#x addr %#llx since cycle %llu", open.first, (unsigned long long)addr,
                (unsigned long long)open.second);
      tb_fail("watchdog: no host response for %llu cycles with %u transactions open (near %u, far %u outstanding)",
              (unsigned long long)quiet, bench.host.outstanding(), bench.near.outstanding(), bench.far.outstanding());
    }
    bench.step();
  }
  bench.model.check_settled();
}

void CorruptionRun::pop_log(unsigned phase) {
  for (auto& entry : bench.pop_log()) {
    if (trace)
      tb_note("%llu corrupt: log code %u source %u page %#llx syndrome %#x quarantined %d",
              (unsigned long long)bench.cycle, entry.code, entry.source, (unsigned long long)entry.page,
              entry.syndrome, entry.quarantined);
    log.push_back({entry, phase});
  }
}

// Phase 0 holds everything up to the first final flush
void CorruptionRun::check_random_phase(const std::vector<uint32_t>& counters) {
  for (auto& damage : damages)
    if (damage.stored) damage.present = same_entry(bench.read_raw_entry(damage.page), damage.bytes);

  std::set<uint64_t> fill_slverr_pages;
  for (auto& item : log) {
    if (item.phase != 0) continue;
    auto& entry = item.entry;
    if (entry.code == MTC_ERR_META_FILL_SLVERR) {
      uint64_t line = line_of_page(entry.page);
      TB_CHECK(entry_page_set.count(entry.page) && fired_fill_slverr[line] > 0,
               "META_FILL_SLVERR logged for page %#llx, whose table line saw no failed fill",
               (unsigned long long)entry.page);
      fired_fill_slverr[line]--;
      fill_slverr_pages.insert(entry.page);
    }
  }
  unsigned unlogged_fills = 0;
  for (auto& [line, left] : fired_fill_slverr) unlogged_fills += left;
  TB_CHECK(unlogged_fills == 0, "%u failed metadata fills were never logged", unlogged_fills);

  for (auto& item : log) {
    if (item.phase != 0) continue;
    auto& entry = item.entry;
    if (entry.code != MTC_ERR_META_UNCORRECTED && entry.code != MTC_ERR_META_RANGE) continue;
    auto kind = entry.code == MTC_ERR_META_RANGE ? EntryDamage::kRange : EntryDamage::kDouble;
    EntryDamage* match = nullptr;
    for (auto& damage : damages) {
      if (damage.consumed || !damage.delivered || damage.page != entry.page || damage.kind != kind) continue;
      if (kind == EntryDamage::kDouble && (entry.syndrome & 0xff) != damage.syndrome) continue;
      match = &damage;
      break;
    }
    TB_CHECK(match, "code %u logged for page %#llx (syndrome %#x) with no matching damage delivered by a fill",
             entry.code, (unsigned long long)entry.page, entry.syndrome);
    TB_CHECK(entry.quarantined && entry.source == MTC_SRC_META, "code %u for page %#llx: source %u quarantined %d",
             entry.code, (unsigned long long)entry.page, entry.source, entry.quarantined);
    match->consumed = true;
  }

  // Damage in place before the first fill is seen by that fill, unless the fill itself failed
  unsigned singles_low = 0, singles_high = 0;
  for (auto& damage : damages) {
    bool seen = damage.before_start && !damage.present && !fill_slverr_pages.count(damage.page);
    if (damage.kind == EntryDamage::kSingle) {
      singles_low += seen;
      singles_high += damage.delivered && !damage.present;
    } else if (seen) {
      TB_CHECK(damage.consumed, "%s damage of page %#llx was read by a fill before the run but never logged",
               kDamageNames[damage.kind], (unsigned long long)damage.page);
    }
    if (damage.kind != EntryDamage::kSingle && damage.present)
      TB_CHECK(!damage.consumed, "page %#llx logged as %s while its damaged entry is still in the table",
               (unsigned long long)damage.page, kDamageNames[damage.kind]);
  }
  uint32_t corrected = counters[MTC_CNT_META_CORR];
  tb_note("corrupt_random: before the final fills META_CORR %u, between %u and %u single-bit errors were seen",
          corrected, singles_low, singles_high);
  TB_CHECK(corrected >= singles_low && corrected <= singles_high,
           "META_CORR %u outside %u to %u, the single-bit errors delivered by fills", corrected, singles_low,
           singles_high);
}

// Every damaged entry still in the table is read by a fill of its own, so each must be reported exactly once
void CorruptionRun::force_present(std::vector<uint32_t>& counters) {
  std::vector<EntryDamage*> pending;
  for (auto& damage : damages)
    if (damage.present) pending.push_back(&damage);
  unsigned singles = 0, uncorrectable = 0;
  for (auto* damage : pending) {
    damage->forced = true;
    damage->delivered = false;
    if (damage->kind == EntryDamage::kSingle)
      singles++;
    else
      uncorrectable++;
  }

  uint32_t corrected_before = counters[MTC_CNT_META_CORR];
  uint32_t uncorrected_before = counters[MTC_CNT_META_UNCORR];
  for (unsigned pass = 0; pass < 3 && !pending.empty(); pass++) {
    for (auto* damage : pending) {
      for (uint64_t way = 2; way < 8; way++) bench.host.push(line_read(uint8_t(way), damage->page % 1024 + 1024 * way, 0, 1));
      bench.drain();
      for (unsigned r = 0; r < 4; r++) bench.host.push(line_read(uint8_t(50 + r), damage->page, 16 * r, 16));
      bench.drain();
    }
    uint32_t status = bench.command(MTC_OP_FLUSH);
    TB_CHECK(!(status & MTC_CMD_STATUS_ERROR), "FLUSH ended with an error (CMD_STATUS %#x)", status);
    std::vector<EntryDamage*> still;
    for (auto* damage : pending)
      if (same_entry(bench.read_raw_entry(damage->page), damage->bytes)) still.push_back(damage);
    pending.swap(still);
  }
  TB_CHECK(pending.empty(), "%zu damaged entries (first page %#llx) were never refilled after their set was evicted",
           pending.size(), pending.empty() ? 0ULL : (unsigned long long)pending[0]->page);

  pop_log(1);
  counters = bench.read_counters();
  for (auto& item : log) {
    if (item.phase != 1 || (foreign && foreign(item.entry))) continue;
    auto& entry = item.entry;
    EntryDamage* match = nullptr;
    for (auto& damage : damages) {
      if (!damage.forced || damage.consumed || damage.page != entry.page) continue;
      bool code_fits = (damage.kind == EntryDamage::kDouble && entry.code == MTC_ERR_META_UNCORRECTED &&
                        (entry.syndrome & 0xff) == damage.syndrome) ||
                       (damage.kind == EntryDamage::kRange && entry.code == MTC_ERR_META_RANGE);
      if (code_fits) match = &damage;
    }
    TB_CHECK(match, "final fills: code %u logged for page %#llx (syndrome %#x) with no such damage in its entry",
             entry.code, (unsigned long long)entry.page, entry.syndrome);
    match->consumed = true;
  }
  for (auto& damage : damages)
    if (damage.forced && damage.kind != EntryDamage::kSingle)
      TB_CHECK(damage.consumed, "final fills: %s damage of page %#llx was read and never logged",
               kDamageNames[damage.kind], (unsigned long long)damage.page);
  uint32_t corrected = counters[MTC_CNT_META_CORR] - corrected_before;
  uint32_t uncorrected = counters[MTC_CNT_META_UNCORR] - uncorrected_before;
  tb_note("corrupt_random: final fills of %zu damaged entries: META_CORR +%u (expected %u), META_UNCORR +%u "
          "(expected %u)",
          size_t(singles + uncorrectable), corrected, singles, uncorrected, uncorrectable);
  TB_CHECK(corrected == singles, "final fills: META_CORR rose by %u for %u single-bit entries", corrected, singles);
  TB_CHECK(uncorrected == uncorrectable, "final fills: META_UNCORR rose by %u for %u uncorrectable entries",
           uncorrected, uncorrectable);
}

// Each damaged stream read alone ends within the stream bound, and poisons what the fault forbids
void CorruptionRun::read_far_faults() {
  uint64_t worst = 0;
  for (auto& fault : far_faults) {
    auto read = line_read(7, fault.page, 0, 64);
    bench.host.push(read);
    bench.drain();
    uint64_t took = read->done_cycle - read->accept_cycle;
    worst = std::max(worst, took);
    TB_CHECK(took <= 1200, "page %#llx with a far %s: read took %llu cycles from AR to the last beat",
             (unsigned long long)fault.page, kFarNames[fault.kind], (unsigned long long)took);
  }
  tb_note("corrupt_random: damaged far pages read alone, worst %llu cycles from AR to the last beat (bound 1,200)",
          (unsigned long long)worst);
  pop_log(2);
}

void CorruptionRun::check_totals() {
  auto counters = bench.read_counters();
  std::map<unsigned, unsigned> by_code;
  for (auto& item : log) {
    auto& entry = item.entry;
    by_code[entry.code]++;
    if (foreign && foreign(entry)) continue;
    switch (entry.code) {
      case MTC_ERR_META_UNCORRECTED:
      case MTC_ERR_META_RANGE:
      case MTC_ERR_META_FILL_SLVERR:
        TB_CHECK(item.phase < 2, "metadata error logged for page %#llx while only far pages were read",
                 (unsigned long long)entry.page);
        break;
      case MTC_ERR_HOST_NEAR_SLVERR:
        TB_CHECK(host_slverr_by_page.count(entry.page) && entry.source == MTC_SRC_HOST && !entry.quarantined,
                 "HOST_NEAR_SLVERR logged for page %#llx (source %u, quarantined %d), which had no near SLVERR",
                 (unsigned long long)entry.page, entry.source, entry.quarantined);
        break;
      case MTC_ERR_NEAR_SLVERR:
        TB_CHECK(entry.source == MTC_SRC_MIGRATE && !entry.quarantined,
                 "NEAR_SLVERR for page %#llx from source %u, quarantined %d", (unsigned long long)entry.page,
                 entry.source, entry.quarantined);
        break;
      case MTC_ERR_CRC:
      case MTC_ERR_FAR_SLVERR: break;
      default:
        TB_CHECK(format_code(entry.code), "log entry with code %u for page %#llx, which nothing injected caused",
                 entry.code, (unsigned long long)entry.page);
    }
    if (entry.code == MTC_ERR_CRC || entry.code == MTC_ERR_FAR_SLVERR || format_code(entry.code)) {
      FarFault* owner = nullptr;
      for (auto& fault : far_faults)
        if (fault.page == entry.page) owner = &fault;
      TB_CHECK(owner, "far stream error %u logged for page %#llx, whose stream was never damaged", entry.code,
               (unsigned long long)entry.page);
      bool fits = owner->kind == FarFault::kFlip ? entry.code != MTC_ERR_FAR_SLVERR : entry.code == MTC_ERR_FAR_SLVERR;
      TB_CHECK(fits && entry.quarantined && entry.source == MTC_SRC_MIGRATE,
               "page %#llx with a far %s logged code %u source %u quarantined %d", (unsigned long long)entry.page,
               kFarNames[owner->kind], entry.code, entry.source, entry.quarantined);
      owner->logged++;
    }
  }

  // Far faults: once per page, and a one-shot fault that went unreported was taken by a preempted job
  unsigned unreported = 0;
  for (auto& fault : far_faults) {
    TB_CHECK(fault.logged <= 1, "page %#llx with a far %s was logged %u times", (unsigned long long)fault.page,
             kFarNames[fault.kind], fault.logged);
    if (fault.persistent)
      TB_CHECK(fault.logged == 1 && fault.hits > 0, "page %#llx with a far %s: %u reads of the beat, %u log entries",
               (unsigned long long)fault.page, kFarNames[fault.kind], fault.hits, fault.logged);
    else if (fault.logged)
      TB_CHECK(fault.hits > 0, "page %#llx logged a far error its one-shot fault never caused",
               (unsigned long long)fault.page);
    else
      unreported += fault.hits > 0;
  }
  TB_CHECK(unreported <= counters[MTC_CNT_PREEMPT], "%u one-shot far faults went unreported with %u preemptions",
           unreported, counters[MTC_CNT_PREEMPT]);

  // Near SLVERR on host reads poisons exactly the failed line, and a read with failed lines reports once
  std::set<uint64_t> slverr_pages(host_slverr_pages.begin(), host_slverr_pages.end());
  std::map<uint64_t, unsigned> poisoned_lines, poisoned_reads, reports;
  unsigned host_injected = 0, host_reports = 0;
  for (auto& [page, injected] : host_slverr_by_page) host_injected += injected;
  for (auto& item : log)
    if (item.entry.code == MTC_ERR_HOST_NEAR_SLVERR && slverr_pages.count(item.entry.page)) {
      reports[item.entry.page]++;
      host_reports++;
    }
  for (auto& txn : txns) {
    if (!slverr_pages.count(txn->page())) continue;
    if (txn->write) {
      TB_CHECK(txn->bresp == kOkay, "write to page %#llx answered %u with no fault on its writes",
               (unsigned long long)txn->page(), txn->bresp);
      continue;
    }
    std::set<unsigned> lines;
    for (size_t beat = 0; beat < txn->rpoison.size(); beat++)
      if (txn->rpoison[beat]) lines.insert(line_of(txn->beats[beat].addr));
    poisoned_lines[txn->page()] += unsigned(lines.size());
    poisoned_reads[txn->page()] += !lines.empty();
  }
  for (uint64_t page : host_slverr_pages) {
    unsigned injected = host_slverr_by_page.count(page) ? host_slverr_by_page[page] : 0;
    TB_CHECK(poisoned_lines[page] == injected, "page %#llx: %u lines of host reads poisoned for %u near SLVERR beats",
             (unsigned long long)page, poisoned_lines[page], injected);
    TB_CHECK(reports[page] == poisoned_reads[page],
             "page %#llx: %u HOST_NEAR_SLVERR reports for %u near SLVERR beats in %u reads", (unsigned long long)page,
             reports[page], injected, poisoned_reads[page]);
  }

  struct Tally {
    unsigned counter;
    std::vector<unsigned> codes;
    bool format;
  } tallies[] = {
      {MTC_CNT_META_UNCORR, {MTC_ERR_META_UNCORRECTED, MTC_ERR_META_RANGE}, false},
      {MTC_CNT_CRC, {MTC_ERR_CRC}, false},
      {MTC_CNT_FMT, {}, true},
      {MTC_CNT_NEAR_SLVERR,
       {MTC_ERR_META_FILL_SLVERR, MTC_ERR_META_WB_SLVERR, MTC_ERR_NEAR_SLVERR, MTC_ERR_HOST_NEAR_SLVERR},
       false},
      {MTC_CNT_FAR_SLVERR, {MTC_ERR_FAR_SLVERR}, false},
      {MTC_CNT_ALLOC_FAULT, {MTC_ERR_ALLOC_DOUBLE_FREE, MTC_ERR_ALLOC_DOUBLE_USE, MTC_ERR_ALLOC_RANGE}, false},
      {MTC_CNT_JOB_TIMEOUT, {MTC_ERR_JOB_TIMEOUT}, false},
      {MTC_CNT_CAPACITY, {MTC_ERR_CAPACITY}, false},
      {MTC_CNT_RETIRED, {MTC_ERR_RETIRED}, false},
  };
  for (auto& tally : tallies) {
    unsigned logged = 0;
    for (auto& [code, seen] : by_code)
      if (tally.format ? format_code(code) : std::count(tally.codes.begin(), tally.codes.end(), code)) logged += seen;
    TB_CHECK(counters[tally.counter] == logged, "counter %u is %u, but the log holds %u reports of its codes",
             tally.counter, counters[tally.counter], logged);
  }
  if (!foreign)
    TB_CHECK(by_code[MTC_ERR_NEAR_SLVERR] == migrate_slverr, "%u NEAR_SLVERR reports for %u failed demotion reads",
             by_code[MTC_ERR_NEAR_SLVERR], migrate_slverr);
  TB_CHECK(counters[MTC_CNT_JOB_TIMEOUT] == 0, "%u jobs passed the watchdog", counters[MTC_CNT_JOB_TIMEOUT]);
  uint32_t overflow = bench.apb_read(MTC_LOG_OVERFLOW);
  TB_CHECK(overflow == 0, "%u reports were lost to a full log", overflow);

  uint32_t irq = bench.apb_read(MTC_IRQ_STATUS);
  struct Class {
    uint32_t bit;
    unsigned counter;
  } classes[] = {{MTC_IRQ_META_CORR, MTC_CNT_META_CORR}, {MTC_IRQ_META_UNCORR, MTC_CNT_META_UNCORR},
                 {MTC_IRQ_CRC, MTC_CNT_CRC},             {MTC_IRQ_FMT, MTC_CNT_FMT},
                 {MTC_IRQ_NEAR_SLVERR, MTC_CNT_NEAR_SLVERR}, {MTC_IRQ_FAR_SLVERR, MTC_CNT_FAR_SLVERR}};
  for (auto& item : classes)
    TB_CHECK(!counters[item.counter] || (irq & item.bit), "IRQ_STATUS %#x lacks bit %#x with counter %u at %u", irq,
             item.bit, item.counter, counters[item.counter]);

  unsigned delivered[3] = {}, consumed[3] = {}, waited = 0, with_reads = 0;
  for (auto& damage : damages) {
    delivered[damage.kind] += damage.delivered || damage.forced;
    consumed[damage.kind] += damage.consumed;
    if (damage.kind != EntryDamage::kSingle && damage.consumed && damage.reads_waiting > 1) {
      with_reads++;
      waited += damage.reads_waiting;
    }
  }
  tb_note("corrupt_random: %zu entry damages (%u single, %u double, %u range read by a fill; %u double and %u range "
          "logged), %u uncorrectable fills with several reads waiting (%u reads), fill SLVERR %u, far faults %zu, "
          "near SLVERR on host reads %u (%u reports) and on demotion reads %u, %zu log entries",
          damages.size(), delivered[0], delivered[1], delivered[2], consumed[1], consumed[2], with_reads, waited,
          by_code[MTC_ERR_META_FILL_SLVERR], far_faults.size(), host_injected, host_reports, migrate_slverr, log.size());
  tb_note("corrupt_random: counters META_CORR %u META_UNCORR %u CRC %u FMT %u NEAR_SLVERR %u FAR_SLVERR %u PROMOTION %u "
          "DEMOTION %u ZERO_PAGE %u INCOMPRESSIBLE %u ABORT %u SERVE %u PREEMPT %u",
          counters[MTC_CNT_META_CORR], counters[MTC_CNT_META_UNCORR], counters[MTC_CNT_CRC], counters[MTC_CNT_FMT],
          counters[MTC_CNT_NEAR_SLVERR], counters[MTC_CNT_FAR_SLVERR], counters[MTC_CNT_PROMOTION],
          counters[MTC_CNT_DEMOTION], counters[MTC_CNT_ZERO_PAGE], counters[MTC_CNT_INCOMPRESSIBLE],
          counters[MTC_CNT_ABORT], counters[MTC_CNT_SERVE], counters[MTC_CNT_PREEMPT]);
}

// Every reported stream or entry error leaves its page QUARANTINED in the table
void CorruptionRun::check_quarantined() {
  std::set<uint64_t> pages;
  for (auto& fault : far_faults)
    if (fault.logged) pages.insert(fault.page);
  for (auto& damage : damages)
    if (damage.consumed) pages.insert(damage.page);
  for (uint64_t page : pages) {
    SecdedResult decoded = secded_decode(bench.read_raw_entry(page));
    EntryFields fields = unpack_fields(decoded.corrected);
    TB_CHECK(decoded.kind == SecdedResult::kClean && fields.state == kQuarantined,
             "page %#llx reported a stream or entry error but its entry reads %s (syndrome %#x)",
             (unsigned long long)page, state_name(fields.state), decoded.syndrome);
  }
  tb_note("corrupt_random: %zu pages with reported errors are QUARANTINED in the table", pages.size());
}

// Entry, far-beat and near-response corruption under host traffic and the sweep
TOP_TEST(corrupt_random) {
  const unsigned rounds = unsigned(bench.args.num("rounds", 24));
  Layout& layout = bench.model.layout;
  layout.page_count = 8192;
  layout.frame_count = 512;
  CorruptionRun run(bench);
  run.trace = bench.args.has("trace_corrupt");
  run.setup();
  run.attach();
  bench.start(true);
  sweep_demoting(bench, 400);
  run.injecting = true;

  for (unsigned round = 0; round < rounds; round++) {
    for (unsigned i = 0, n = bench.rng.below(3); i < n; i++)
      run.damage_entry(run.entry_pages[bench.rng.below(unsigned(run.entry_pages.size()))], false);
    if (bench.rng.chance(30)) run.arm_fill_slverr();
    run.traffic_round(40);
    run.settle();
    run.pop_log(0);
    bench.run(bench.rng.below(3000));

    // Sector and frame ownership midway, with the sweep held
    if (round == rounds / 2 && bench.args.num("audit_midway", 1)) {
      bench.enable(true, false);
      bench.run(20000);
      bench.audit();
      run.pop_log(0);
      sweep_demoting(bench, 400);
    }
  }

  // Quiesce, then account for everything the run did
  run.injecting = false;
  run.armed_fill_slverr.clear();
  bench.enable(true, false);
  bench.run(20000);
  bench.drain(400000);
  uint32_t status = bench.command(MTC_OP_FLUSH);
  TB_CHECK(!(status & MTC_CMD_STATUS_ERROR), "FLUSH ended with an error (CMD_STATUS %#x)", status);
  run.pop_log(0);
  auto counters = bench.read_counters();
  run.check_random_phase(counters);
  run.force_present(counters);
  run.read_far_faults();
  run.check_totals();
  print_stats(bench, "corrupt_random");
  bench.audit();
  run.check_quarantined();
}

// Several reads of one page wait on a fill that brings back a double-bit error
TOP_TEST(corrupt_double_outstanding) {
  bench.clear_table();
  preload_near_range(bench, 0, 4);
  auto contents = compressible(2);
  const uint64_t near_page = 64, far_page = 68, zero_page = 72, single_page = 76;
  bench.preload_near(near_page, random_page(bench.rng));
  auto far = bench.preload_far(far_page, contents[0]);
  bench.preload_zero(zero_page);
  auto single_far = bench.preload_far(single_page, contents[1]);

  std::map<uint64_t, unsigned> syndromes;
  for (uint64_t page : {near_page, far_page, zero_page}) {
    Entry128 entry = bench.read_raw_entry(page);
    unsigned a = bench.rng.below(128), b = (a + 1 + bench.rng.below(127)) % 128;
    entry.flip(a);
    entry.flip(b);
    bench.write_raw_entry(page, entry);
    syndromes[page] = secded_decode(entry).syndrome;
    bench.model.page(page).quarantined_since = 0;
  }
  Entry128 single = bench.read_raw_entry(single_page);
  single.flip(bench.rng.below(128));
  bench.write_raw_entry(single_page, single);

  // Fixed latency keeps the fill well behind the last acceptance
  for (MemModel* memory : {&bench.near, &bench.far}) {
    memory->config.latency_min = memory->config.latency_max = 60;
    memory->config.ready_percent = 100;
  }
  std::map<uint64_t, uint64_t> fill_cycle;
  bench.near.on_read_beat = [&](uint8_t id, uint64_t addr, bool, std::vector<uint8_t>&, unsigned&) {
    if (source_of(id) == kSourceMeta) fill_cycle.emplace(addr, bench.cycle);
  };
  std::set<uint64_t> far_reads;
  bench.far.on_ar = [&](uint8_t, uint64_t addr, unsigned) { far_reads.insert(addr / kSectorBytes); };
  bench.start();
  bench.host.config.valid_percent = 100;

  std::map<uint64_t, std::vector<HostTxnPtr>> reads, writes;
  for (uint64_t page : {near_page, far_page, zero_page, single_page}) {
    for (unsigned i = 0; i < 8; i++) {
      reads[page].push_back(line_read(uint8_t(8 * (page - 64) + i), page, 8 * i, 4));
      bench.host.push(reads[page].back());
    }
    writes[page].push_back(line_write(bench.rng, uint8_t(page), page, 3, 2));
    bench.host.push(writes[page].back());
    bench.drain();
  }

  for (uint64_t page : {near_page, far_page, zero_page, single_page}) {
    uint64_t line = bench.model.layout.entry_addr(page) & ~63ULL;
    TB_CHECK(fill_cycle.count(line), "page %#llx was never filled", (unsigned long long)page);
    unsigned poisoned = 0;
    for (auto& read : reads[page]) {
      TB_CHECK(read->accept_cycle < fill_cycle[line], "a read of page %#llx was accepted after its fill returned",
               (unsigned long long)page);
      poisoned += read->poisoned_beats();
    }
    bool bad = syndromes.count(page);
    tb_note("corrupt_double_outstanding: page %#llx (%s entry), 8 reads accepted before the fill at cycle %llu, "
            "%u of 32 beats poisoned, write answered %u",
            (unsigned long long)page, bad ? "double-bit" : "single-bit", (unsigned long long)fill_cycle[line], poisoned,
            writes[page][0]->bresp);
    TB_CHECK(poisoned == (bad ? 32u : 0u), "page %#llx: %u of 32 beats poisoned", (unsigned long long)page, poisoned);
    TB_CHECK(writes[page][0]->bresp == (bad ? kSlverr : kOkay), "write to page %#llx answered %u",
             (unsigned long long)page, writes[page][0]->bresp);
  }
  TB_CHECK(!far_reads.count(far.sector), "a far read was sized from the damaged entry of page %#llx",
           (unsigned long long)far_page);
  TB_CHECK(far_reads.count(single_far.sector), "the single-bit page was never read from the far tier");

  // Later requests find the pages quarantined and report nothing new
  for (uint64_t page : {near_page, far_page, zero_page}) {
    bench.host.push(line_read(1, page, 0, 64));
    bench.host.push(line_write(bench.rng, 2, page, 9, 1));
  }
  bench.drain();

  auto counters = bench.read_counters();
  auto log = bench.pop_log();
  tb_note("corrupt_double_outstanding: META_UNCORR %u META_CORR %u, %zu log entries", counters[MTC_CNT_META_UNCORR],
          counters[MTC_CNT_META_CORR], log.size());
  std::map<uint64_t, unsigned> logged;
  for (auto& entry : log) {
    TB_CHECK(entry.code == MTC_ERR_META_UNCORRECTED && entry.source == MTC_SRC_META && entry.quarantined,
             "log entry code %u source %u quarantined %d for page %#llx", entry.code, entry.source, entry.quarantined,
             (unsigned long long)entry.page);
    TB_CHECK(syndromes.count(entry.page), "log entry for page %#llx, whose entry was not damaged twice",
             (unsigned long long)entry.page);
    TB_CHECK((entry.syndrome & 0xff) == syndromes[entry.page], "page %#llx logged syndrome %#x, expected %#x",
             (unsigned long long)entry.page, entry.syndrome, syndromes[entry.page]);
    logged[entry.page]++;
  }
  for (auto& [page, syndrome] : syndromes)
    TB_CHECK(logged[page] == 1, "page %#llx logged %u times", (unsigned long long)page, logged[page]);
  TB_CHECK(counters[MTC_CNT_META_UNCORR] == 3, "META_UNCORR %u, expected 3", counters[MTC_CNT_META_UNCORR]);
  TB_CHECK(counters[MTC_CNT_META_CORR] == 1, "META_CORR %u, expected 1", counters[MTC_CNT_META_CORR]);
  TB_CHECK(bench.apb_read(MTC_IRQ_STATUS) & MTC_IRQ_META_UNCORR, "META_UNCORR interrupt status not raised");

  // The table ends with the quarantined entries and nothing left in them
  bench.audit();
  for (auto& [page, syndrome] : syndromes) {
    SecdedResult decoded = secded_decode(bench.read_raw_entry(page));
    EntryFields fields = unpack_fields(decoded.corrected);
    TB_CHECK(decoded.kind == SecdedResult::kClean && fields.state == kQuarantined && !fields.incompressible &&
                 fields.frame == 0 &&
                 fields.sector == 0 && fields.size_class == 0 && fields.length == 0,
             "page %#llx entry after the flush: state %s frame %u sector %u class %u length %u",
             (unsigned long long)page, state_name(fields.state), fields.frame, fields.sector, fields.size_class,
             fields.length);
  }
  print_stats(bench, "corrupt_double_outstanding");
}
