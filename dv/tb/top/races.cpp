#include "races.h"

#include <lz4.h>

#include <set>

#include "mtc_regs.h"

namespace {

constexpr unsigned kSourceMigrate = 3;

}  // namespace

std::shared_ptr<PageBytes> headed_page(Rng& rng, unsigned random_bytes) {
  auto page = std::make_shared<PageBytes>();
  for (unsigned i = 0; i < random_bytes; i++) (*page)[i] = uint8_t(rng.next());
  return page;
}

int lz4_length(const PageBytes& page) {
  std::vector<char> out(LZ4_compressBound(4096));
  return LZ4_compress_default(reinterpret_cast<const char*>(page.data()), out.data(), 4096, int(out.size()));
}

uint32_t read_counter(Bench& bench, unsigned n) { return bench.apb_read(MTC_COUNTER(n)); }

void mark_referenced(Bench& bench, uint64_t page) {
  EntryFields fields = unpack_fields(bench.read_raw_entry(page));
  fields.referenced = true;
  bench.write_entry(page, fields);
}

void set_policy(Bench& bench, uint32_t low, uint32_t high, uint64_t sweep_start, uint32_t bw_bytes,
                uint32_t bw_burst) {
  bench.apb_write(MTC_LOW_WATERMARK, low);
  bench.apb_write(MTC_HIGH_WATERMARK, high);
  bench.apb_write(MTC_SWEEP_START, uint32_t(sweep_start));
  bench.apb_write(MTC_SWEEP_INTERVAL, 4);
  bench.apb_write(MTC_BW_BYTES, bw_bytes);
  bench.apb_write(MTC_BW_BURST, bw_burst);
}

void start_frames_in_use(Bench& bench) {
  fixed_latency(bench.near, 30);
  fixed_latency(bench.far, 30);
  bench.start(false);
  full_speed_host(bench);
  TB_CHECK(bench.apb_read(MTC_FREE_FRAMES) == 0, "FREE_FRAMES %u with every frame preloaded",
           bench.apb_read(MTC_FREE_FRAMES));
}

void open_sweep(Bench& bench, bool migrate) {
  bench.apb_write(MTC_SWEEP_INTERVAL, 1);
  bench.apb_write(MTC_BW_BYTES, 0x100000);
  bench.apb_write(MTC_BW_BURST, 0x100000);
  bench.apb_write(MTC_LOW_WATERMARK, 0);
  bench.apb_write(MTC_HIGH_WATERMARK, 0x3FFFFFF);
  bench.enable(true, migrate);
}

void quiesce(Bench& bench, uint64_t cycles) {
  bench.enable(true, false);
  bench.run(cycles);
}

uint64_t slot_count(const Layout& layout, unsigned size_class) {
  return size_class == 0 ? layout.frame_count : layout.class_slot_count[size_class];
}

uint64_t ring_address(const Layout& layout, unsigned size_class) {
  uint64_t lines = 0;
  for (unsigned c = 0; c < size_class; c++) lines += (slot_count(layout, c) + 15) / 16;
  return layout.ring_base + 128 + 64 * lines;
}

uint64_t bitmap_address(const Layout& layout, unsigned size_class) {
  uint64_t lines = 0;
  for (unsigned c = 0; c < size_class; c++) lines += (slot_count(layout, c) + 511) / 512;
  return layout.bitmap_base + 64 * lines;
}

void start_with_rings(Bench& bench, const std::map<unsigned, std::vector<uint32_t>>& rings,
                      const std::map<unsigned, uint32_t>& bumps, bool migrate) {
  bench.reset();
  bench.run(2);
  bench.program_layout();
  const Layout& l = bench.model.layout;
  for (unsigned c = 0; c < 8; c++) {
    uint64_t slots = slot_count(l, c);
    uint32_t used = c == 0 ? bench.frames_used : bench.slots_used[c];
    auto found_bump = bumps.find(c);
    uint32_t bump = found_bump == bumps.end() ? used : found_bump->second;
    uint32_t count = 0;
    auto found_ring = rings.find(c);
    if (found_ring != rings.end()) {
      count = uint32_t(found_ring->second.size());
      bench.near.poke(ring_address(l, c), reinterpret_cast<const uint8_t*>(found_ring->second.data()), 4 * count);
    }
    uint32_t words[4] = {0, slots ? uint32_t(count % slots) : 0, count, bump};
    bench.near.poke(l.ring_base + 16 * c, reinterpret_cast<const uint8_t*>(words), 16);
  }
  bench.reserve_bitmap();
  uint32_t status = bench.command(MTC_OP_RESTORE);
  TB_CHECK(!(status & MTC_CMD_STATUS_ERROR), "RESTORE ended with an error (CMD_STATUS %#x)", status);
  bench.enable(true, migrate);
}

TableView read_table(Bench& bench) {
  const Layout& l = bench.model.layout;
  TableView view;
  for (uint64_t page = 0; page < l.page_count; page++) {
    SecdedResult decoded = secded_decode(bench.read_raw_entry(page));
    if (decoded.kind != SecdedResult::kClean) continue;
    EntryFields f = unpack_fields(decoded.corrected);
    view.entries[page] = f;
    view.states[f.state]++;
    if (f.state == kNear) {
      view.incompressible += f.incompressible;
      auto owner = view.slot_owner[0].emplace(f.frame, page);
      TB_CHECK(owner.second, "table: frame %u held by pages %#llx and %#llx", f.frame,
               (unsigned long long)owner.first->second, (unsigned long long)page);
    } else if (f.state == kQuarantined && f.incompressible) {
      view.slot_owner[0].emplace(f.frame, page);
    } else if (f.state == kFar && f.size_class >= 1 && f.size_class <= 7) {
      unsigned c = f.size_class;
      view.far_by_class[c]++;
      uint64_t offset = uint64_t(f.sector) - l.class_sector_base[c];
      TB_CHECK(f.sector >= l.class_sector_base[c] && offset % c == 0 && offset / c < l.class_slot_count[c],
               "table: page %#llx sector %u is not a slot of class %u", (unsigned long long)page, f.sector, c);
      auto owner = view.slot_owner[c].emplace(offset / c, page);
      TB_CHECK(owner.second, "table: slot %llu of class %u (sector %u) held by pages %#llx and %#llx",
               (unsigned long long)(offset / c), c, f.sector, (unsigned long long)owner.first->second,
               (unsigned long long)page);
    }
  }

  // Slots of different classes must not overlap either
  std::map<uint64_t, uint64_t> sector_owner;
  for (unsigned c = 1; c < 8; c++)
    for (auto& [slot, page] : view.slot_owner[c])
      for (unsigned s = 0; s < c; s++) {
        uint64_t sector = l.class_sector_base[c] + c * slot + s;
        auto owner = sector_owner.emplace(sector, page);
        TB_CHECK(owner.second, "table: sector %llu held by pages %#llx and %#llx", (unsigned long long)sector,
                 (unsigned long long)owner.first->second, (unsigned long long)page);
      }
  return view;
}

RingReport audit_allocator(Bench& bench, const TableView& table) {
  const Layout& l = bench.model.layout;
  RingReport report;
  for (unsigned c = 0; c < 8; c++) {
    uint64_t slots = slot_count(l, c);
    if (!slots) continue;
    uint32_t words[4];
    bench.near.peek(l.ring_base + 16 * c, reinterpret_cast<uint8_t*>(words), 16);
    uint32_t head = words[0], tail = words[1], count = words[2], bump = words[3];
    report.bump[c] = bump;
    report.ring_entries[c] = count;
    TB_CHECK(head < slots && tail < slots && count <= slots && bump <= slots,
             "save area of class %u: head %u tail %u count %u bump %u for %llu slots", c, head, tail, count, bump,
             (unsigned long long)slots);
    TB_CHECK(tail == (head + count) % slots, "save area of class %u: tail %u, head %u and count %u", c, tail, head,
             count);

    std::vector<uint8_t> bits((slots + 511) / 512 * 64);
    bench.near.peek(bitmap_address(l, c), bits.data(), bits.size());
    auto bit = [&](uint64_t i) { return (bits[i / 8] >> (i % 8)) & 1; };
    auto& owners = table.slot_owner[c];

    // Ring entries from head, each a distinct free slot with its bit clear
    std::set<uint32_t> in_ring;
    for (uint32_t k = 0; k < count; k++) {
      uint64_t position = (uint64_t(head) + k) % slots;
      uint32_t word = 0;
      bench.near.peek(ring_address(l, c) + 4 * position, reinterpret_cast<uint8_t*>(&word), 4);
      TB_CHECK(word < bump, "ring of class %u position %llu holds %#x, bump is %u", c,
               (unsigned long long)position, word, bump);
      TB_CHECK(in_ring.insert(word).second, "ring of class %u holds slot %u twice", c, word);
      auto owner = owners.find(word);
      TB_CHECK(owner == owners.end(), "ring of class %u holds slot %u, which page %#llx owns", c, word,
               owner == owners.end() ? 0ULL : (unsigned long long)owner->second);
      TB_CHECK(!bit(word), "ring of class %u holds slot %u with its bitmap bit set", c, word);
    }

    // Bitmap bits against the owners
    for (uint64_t i = 0; i < slots; i++) {
      bool owned = owners.count(i) != 0;
      if (owned) {
        TB_CHECK(bit(i), "bitmap bit of class %u slot %llu is clear, but page %#llx owns the slot", c,
                 (unsigned long long)i, (unsigned long long)owners.at(i));
        TB_CHECK(i < bump, "class %u slot %llu is owned but lies above bump %u", c, (unsigned long long)i, bump);
      } else if (!in_ring.count(uint32_t(i))) {
        TB_CHECK(!bit(i), "bitmap bit of class %u slot %llu is set, but no page owns it and it is not in the ring",
                 c, (unsigned long long)i);
        if (i < bump) report.lost[c]++;
      }
    }
  }
  return report;
}

void MigrationTraffic::attach(Bench& bench) {
  bench.near.on_ar = [this, &bench](uint8_t id, uint64_t addr, unsigned len) {
    if ((id >> 6) == kSourceMigrate) events.push_back(PortEvent{bench.cycle, false, false, addr, 64 * (len + 1)});
  };
  bench.near.on_aw = [this, &bench](uint8_t id, uint64_t addr, unsigned len) {
    if ((id >> 6) == kSourceMigrate) events.push_back(PortEvent{bench.cycle, false, true, addr, 64 * (len + 1)});
  };
  bench.far.on_ar = [this, &bench](uint8_t, uint64_t addr, unsigned len) {
    events.push_back(PortEvent{bench.cycle, true, false, addr, 32 * (len + 1)});
  };
  bench.far.on_aw = [this, &bench](uint8_t, uint64_t addr, unsigned len) {
    events.push_back(PortEvent{bench.cycle, true, true, addr, 32 * (len + 1)});
  };
}

std::vector<std::shared_ptr<PageBytes>> far_contents(unsigned count) {
  std::vector<std::shared_ptr<PageBytes>> pages;
  for (auto& page : corpus_pages()) {
    if (page.kind != PageClass::Elf && page.kind != PageClass::Python) continue;
    auto bytes = std::make_shared<PageBytes>(page.bytes);
    int length = lz4_length(*bytes);
    if (length > 0 && length <= int(kStreamMax)) pages.push_back(bytes);
  }
  TB_CHECK(!pages.empty(), "corpus has no compressible page");
  std::vector<std::shared_ptr<PageBytes>> picked;
  for (unsigned i = 0; i < count; i++) picked.push_back(pages[i % pages.size()]);
  return picked;
}

void expect_log_codes(Bench& bench, const char* name, const std::set<unsigned>& allowed, unsigned* matching) {
  auto log = bench.pop_log();
  unsigned hits = 0;
  for (auto& entry : log) {
    tb_note("%s: log code %u source %u page %#llx syndrome %#x", name, entry.code, entry.source,
            (unsigned long long)entry.page, entry.syndrome);
    TB_CHECK(allowed.count(entry.code), "%s: unexpected log code %u for page %#llx", name, entry.code,
             (unsigned long long)entry.page);
    hits++;
  }
  if (matching) *matching = hits;
}

std::vector<std::shared_ptr<PageBytes>> compressible_corpus(unsigned count, unsigned skip, int longest) {
  std::vector<std::shared_ptr<PageBytes>> pages;
  unsigned seen = 0;
  for (auto& page : corpus_pages()) {
    if (page.kind != PageClass::Elf && page.kind != PageClass::Python) continue;
    auto bytes = std::make_shared<PageBytes>(page.bytes);
    int length = lz4_length(*bytes);
    if (length <= 0 || length > longest) continue;
    if (seen++ < skip) continue;
    pages.push_back(bytes);
    if (pages.size() == count) break;
  }
  TB_CHECK(pages.size() == count, "corpus has only %zu pages of at most %d stored bytes past the first %u",
           pages.size(), longest, skip);
  return pages;
}

std::vector<std::shared_ptr<PageBytes>> compressible_of_class(PageClass kind, unsigned count) {
  std::vector<std::shared_ptr<PageBytes>> pages;
  for (auto& page : corpus_pages()) {
    if (page.kind != kind) continue;
    auto bytes = std::make_shared<PageBytes>(page.bytes);
    int length = lz4_length(*bytes);
    if (length > 0 && length <= int(kStreamMax)) pages.push_back(bytes);
    if (pages.size() == count) break;
  }
  TB_CHECK(pages.size() == count, "corpus has only %zu compressible %s pages", pages.size(), page_class_name(kind));
  return pages;
}

TableView flushed_table(Bench& bench) {
  uint32_t status = bench.command(MTC_OP_FLUSH);
  TB_CHECK(!(status & MTC_CMD_STATUS_ERROR), "FLUSH ended with an error (CMD_STATUS %#x)", status);
  return read_table(bench);
}

void save_and_audit(Bench& bench, const char* name) {
  TableView table = flushed_table(bench);
  bench.enable(false);
  bench.run(3000);
  uint32_t status = bench.command(MTC_OP_SAVE);
  TB_CHECK(!(status & MTC_CMD_STATUS_ERROR), "SAVE ended with an error (CMD_STATUS %#x)", status);
  RingReport report = audit_allocator(bench, table);
  std::string text;
  for (unsigned c = 0; c < 8; c++)
    if (slot_count(bench.model.layout, c))
      text += " class " + std::to_string(c) + ": bump " + std::to_string(report.bump[c]) + " ring " +
              std::to_string(report.ring_entries[c]) + " lost " + std::to_string(report.lost[c]) + ",";
  tb_note("%s: allocator after SAVE:%s", name, text.c_str());
  for (unsigned c = 0; c < 8; c++)
    TB_CHECK(report.lost[c] == 0, "%s: %u slots of class %u are neither owned nor free", name, report.lost[c], c);
}

void expect_clean_log(Bench& bench, const char* name) {
  auto log = bench.pop_log();
  for (auto& entry : log)
    tb_note("%s: log code %u source %u page %#llx syndrome %#x", name, entry.code, entry.source,
            (unsigned long long)entry.page, entry.syndrome);
  TB_CHECK(log.empty(), "%s: %zu errors logged in a run that injects none", name, log.size());
}

void expect_log_pages(Bench& bench, const char* name, const std::set<std::pair<unsigned, uint64_t>>& wanted) {
  std::set<std::pair<unsigned, uint64_t>> seen;
  for (auto& entry : bench.pop_log()) {
    tb_note("%s: log code %u source %u page %#llx quarantined %d", name, entry.code, entry.source,
            (unsigned long long)entry.page, entry.quarantined);
    TB_CHECK(!entry.quarantined, "%s: page %#llx quarantined", name, (unsigned long long)entry.page);
    seen.insert({entry.code, entry.page});
  }
  for (auto& item : seen)
    TB_CHECK(wanted.count(item), "%s: unexpected log code %u for page %#llx", name, item.first,
             (unsigned long long)item.second);
  for (auto& item : wanted)
    TB_CHECK(seen.count(item), "%s: no log code %u for page %#llx", name, item.first,
             (unsigned long long)item.second);
}

void read_back(Bench& bench, uint64_t count) {
  for (uint64_t page = 0; page < count; page++) bench.host.push(line_read(uint8_t(page & 15), page, 0, 64));
  bench.drain(200000);
}

uint32_t job_timeout(Bench& bench) { return uint32_t(bench.args.num("job_timeout", MTC_JOB_TIMEOUT_RESET)); }

bool is_frame_read(uint8_t id) { return (id >> 6) == kSourceMigrate && ((id >> 4) & 3) == 1; }

void FrameReads::attach(Bench& bench) {
  const Layout& l = bench.model.layout;
  bench.near.on_ar = [this, &bench, &l](uint8_t id, uint64_t addr, unsigned) {
    if (!is_frame_read(id) || addr < l.frame_base || addr >= l.frame_addr(l.frame_count) || addr % 4096) return;
    auto found = page_of_frame.find((addr - l.frame_base) / 4096);
    uint64_t page = found == page_of_frame.end() ? ~0ULL : found->second;
    order.push_back({page, bench.cycle});
    count[page]++;
  };
}

void PortMonitor::attach(Bench& bench) {
  bench.on_cycle = [this, &bench] { sample(bench); };
}

void PortMonitor::channel(Bench& bench, unsigned index, bool valid, bool ready, uint8_t id, uint64_t addr,
                          unsigned len, bool far, bool write) {
  if (valid && !pending[index]) {
    bursts.push_back(PortBurst{bench.cycle, far, write, id, addr, (len + 1) * (far ? 32u : 64u)});
    if (on_burst) on_burst(bursts.back());
  }
  pending[index] = valid && !ready;
}

void PortMonitor::sample(Bench& bench) {
  Vmtc_top* t = bench.top;
  channel(bench, 0, t->near_arvalid_o, t->near_arready_i, t->near_arid_o, t->near_araddr_o, t->near_arlen_o, false,
          false);
  channel(bench, 1, t->near_awvalid_o, t->near_awready_i, t->near_awid_o, t->near_awaddr_o, t->near_awlen_o, false,
          true);
  channel(bench, 2, t->far_arvalid_o, t->far_arready_i, t->far_arid_o, t->far_araddr_o, t->far_arlen_o, true, false);
  channel(bench, 3, t->far_awvalid_o, t->far_awready_i, t->far_awid_o, t->far_awaddr_o, t->far_awlen_o, true, true);
  far_aw_waiting = pending[3];
}

uint64_t PortMonitor::background_bytes(uint64_t from, uint64_t to) const {
  uint64_t total = 0;
  for (auto& burst : bursts)
    if (burst.background() && burst.cycle >= from && burst.cycle < to) total += burst.bytes;
  return total;
}

void wait_jobs_idle(Bench& bench, uint64_t limit) {
  bench.run_until([&] { return !(bench.apb_read(MTC_STATUS) & MTC_STATUS_JOBS_BUSY); }, limit,
                  "STATUS.JOBS_BUSY to clear");
}

uint32_t check_saved_allocator(Bench& bench, const char* name) {
  TableView table = read_table(bench);
  RingReport report = audit_allocator(bench, table);
  for (unsigned c = 0; c < 8; c++)
    TB_CHECK(report.lost[c] == 0, "%s: %u slots of class %u are neither owned nor free", name, report.lost[c], c);
  uint32_t free_frames = bench.apb_read(MTC_FREE_FRAMES);
  uint64_t held = table.slot_owner[0].size();
  TB_CHECK(free_frames == bench.model.layout.frame_count - held, "%s: FREE_FRAMES %u with %llu of %llu frames held",
           name, free_frames, (unsigned long long)held, (unsigned long long)bench.model.layout.frame_count);
  tb_note("%s: saved with %u NEAR and %u FAR pages, FREE_FRAMES %u", name, table.states[kNear], table.states[kFar],
          free_frames);
  return free_frames;
}
