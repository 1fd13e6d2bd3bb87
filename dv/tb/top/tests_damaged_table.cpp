// Table regions that can be neither read nor written, and the pages outside them
#include <algorithm>
#include <set>

#include "mtc_regs.h"
#include "races.h"

namespace {

constexpr uint64_t kBlockBytes = 4096;
constexpr uint64_t kEntriesPerBlock = kBlockBytes / 16;
constexpr unsigned kCacheSets = 1024;

struct DamagedTable {
  Bench& bench;
  std::vector<std::pair<uint64_t, uint64_t>> regions;  // table blocks, first and one past the last
  std::vector<uint64_t> healthy, damaged;
  std::set<uint64_t> merged_blocks;  // healthy blocks a merge of runs may take
  std::vector<uint64_t> lost;  // pages of those blocks, which may answer SLVERR
  std::map<uint64_t, unsigned> wb_reports_by_block;
  unsigned fill_reports = 0;

  explicit DamagedTable(Bench& bench_in) : bench(bench_in) {}

  uint64_t block_of(uint64_t page) const { return page / kEntriesPerBlock; }
  bool in_region(uint64_t page) const {
    for (auto& [first, end] : regions)
      if (block_of(page) >= first && block_of(page) < end) return true;
    return false;
  }

  // Near SLVERR on every metadata read and write of the regions
  void add_faults() {
    const Layout& layout = bench.model.layout;
    for (auto& [first, end] : regions) {
      MemFault fault;
      fault.kind = MemFault::kSlverr;
      fault.on_read = fault.on_write = true;
      fault.low = layout.table_base + first * kBlockBytes;
      fault.high = layout.table_base + end * kBlockBytes;
      bench.near.faults.push_back(fault);
    }
  }

  void mark_damaged(uint64_t page) {
    TB_CHECK(in_region(page), "page %#llx lies outside the damaged regions", (unsigned long long)page);
    bench.model.page(page).quarantined_since = 0;
    damaged.push_back(page);
  }

  void read_each(const std::vector<uint64_t>& pages, unsigned lines) {
    unsigned id = 0;
    for (uint64_t page : pages) {
      bench.host.push(line_read(uint8_t(id++ % 32), page, lines == 64 ? 0 : bench.rng.below(64 - lines), lines));
      if (bench.host.outstanding() > 16) bench.drain();
    }
    bench.drain();
  }

  void write_each(const std::vector<uint64_t>& pages) {
    unsigned id = 0;
    for (uint64_t page : pages) bench.host.push(line_write(bench.rng, uint8_t(32 + id++ % 16), page, 0, 64));
    bench.drain();
  }

  // Only the metadata errors of the regions may be logged
  void pop_log() {
    for (auto& entry : bench.pop_log()) {
      TB_CHECK(entry.source == MTC_SRC_META &&
                   (entry.code == MTC_ERR_META_FILL_SLVERR || entry.code == MTC_ERR_META_WB_SLVERR),
               "log entry with code %u source %u for page %#llx", entry.code, entry.source,
               (unsigned long long)entry.page);
      TB_CHECK(in_region(entry.page) || merged_blocks.count(block_of(entry.page)),
               "code %u logged for page %#llx, whose table block %llu is healthy", entry.code,
               (unsigned long long)entry.page, (unsigned long long)block_of(entry.page));
      if (entry.code == MTC_ERR_META_WB_SLVERR)
        wb_reports_by_block[block_of(entry.page)]++;
      else
        fill_reports++;
    }
  }

  // Every healthy page whole, then the damaged ones, and the healthy ones again once those reads have pushed
  // some of their entries out
  void check_pages(const char* name) {
    read_each(healthy, 64);
    read_each(damaged, 1);
    read_each(healthy, 64);
    read_each(lost, 64);
    pop_log();
    std::string blocks;
    for (auto& [block, reports] : wb_reports_by_block) blocks += " " + std::to_string(block);
    tb_note("%s: %zu healthy pages read back whole, %zu damaged pages answered SLVERR; %u fill reports, "
            "write-back reports for %zu table blocks:%s",
            name, healthy.size(), damaged.size(), fill_reports, wb_reports_by_block.size(), blocks.c_str());
  }
};

void check_blocks_given_up(const DamagedTable& table, size_t at_least) {
  TB_CHECK(table.wb_reports_by_block.size() >= at_least,
           "write-backs failed for good in %zu table blocks, the test needs at least %zu",
           table.wb_reports_by_block.size(), at_least);
}

// The upper half of an 8,192-page table fails, 16 blocks from table block 16. Reads of the four pages of
// six cache sets in that half leave QUARANTINED entries, and zero-fill writes to the four pages of the same
// sets in the lower half push them out, so their write-backs fail and at least nine blocks are given up.
void wide_region(Bench& bench, uint64_t table_base, const char* name) {
  Layout& layout = bench.model.layout;
  layout.page_count = 8192;
  layout.table_base = table_base;
  layout.frame_count = 256;
  bench.clear_table();
  DamagedTable table(bench);
  table.regions.push_back({16, 32});

  const uint64_t sets[] = {0x060, 0x160, 0x260, 0x360, 0x1A0, 0x3A0};
  std::vector<uint64_t> written;
  for (uint64_t set : sets)
    for (uint64_t way = 0; way < 4; way++) {
      written.push_back(set + way * kCacheSets);
      table.mark_damaged(4096 + set + way * kCacheSets);
    }
  for (uint64_t block = 0; block < 16; block++) {
    uint64_t page = block * kEntriesPerBlock + 17 + block;
    bench.preload_near(page, random_page(bench.rng));
    table.healthy.push_back(page);
  }
  table.add_faults();
  bench.start();

  table.read_each(table.damaged, 1);
  table.write_each(written);
  bench.run(5000);
  table.pop_log();
  table.healthy.insert(table.healthy.end(), written.begin(), written.end());
  table.check_pages(name);
  check_blocks_given_up(table, 9);
  print_stats(bench, name);
}

}  // namespace

// Table base at a block whose low byte is 0xE1, so the damaged half runs from block 0xF1 to 0x100
TOP_TEST(damaged_table_region) { wide_region(bench, 0xE1000, "damaged_table_region"); }

// Random 4 KiB-aligned table base whose damaged half straddles a 4 GiB boundary of the near tier
TOP_TEST(damaged_table_region_boundary) {
  uint64_t boundary = uint64_t(bench.rng.range(1, 31)) << 32;
  uint64_t into = kBlockBytes * bench.rng.range(1, 15);
  uint64_t table_base = boundary - into - 16 * kBlockBytes;
  tb_note("damaged_table_region_boundary: table base %#llx, damaged half %#llx to %#llx",
          (unsigned long long)table_base, (unsigned long long)(table_base + 16 * kBlockBytes),
          (unsigned long long)(table_base + 32 * kBlockBytes));
  wide_region(bench, table_base, "damaged_table_region_boundary");
}

// Damaged regions of one to three table blocks with healthy blocks between them, two preloaded and two
// written pages in every healthy block. The blocks of a region fail in address order, one flush each, so
// each region stays one run, and the regions fail in random order. With a ninth region, one healthy block
// lies between it and the nearest region and two between it and the next one. It fails last, joins the
// nearest run and may take the block between, while every other page keeps its data.
static void separate_regions(Bench& bench, bool ninth, const char* name) {
  Layout& layout = bench.model.layout;
  layout.page_count = 8192;
  layout.table_base = 0x40000 + kBlockBytes * bench.rng.below(64);
  layout.frame_count = 256;
  const uint64_t blocks = layout.page_count / kEntriesPerBlock;
  bench.clear_table();
  DamagedTable table(bench);
  uint64_t ninth_block = 0;
  const unsigned count = ninth ? 8 : unsigned(bench.args.num("regions", 8));
  TB_CHECK(count >= 1 && count <= 8, "one to eight regions");
  for (;;) {
    table.regions.clear();
    unsigned wide_gap = ninth ? bench.rng.below(7) : 8;
    uint64_t next = bench.rng.below(2);
    for (unsigned r = 0; r < count; r++) {
      uint64_t length = bench.rng.range(1, ninth ? 2 : 3);
      table.regions.push_back({next, next + length});
      next += length;
      if (r == wide_gap) {
        ninth_block = next + 1;
        next += 4;
      } else {
        next += bench.rng.range(1, 2);
      }
    }
    if (table.regions.back().second <= blocks) break;
  }
  std::string text;
  for (auto& [first, end] : table.regions) text += " " + std::to_string(first) + "-" + std::to_string(end - 1);
  if (ninth) {
    text += ", then " + std::to_string(ninth_block);
    table.merged_blocks.insert(ninth_block - 1);
  }
  tb_note("%s: table base %#llx, damaged blocks%s", name, (unsigned long long)layout.table_base, text.c_str());

  std::vector<uint64_t> written;
  for (uint64_t block = 0; block < blocks; block++) {
    if (table.in_region(block * kEntriesPerBlock) || (ninth && block == ninth_block)) continue;
    std::vector<uint64_t> offsets;
    while (offsets.size() < 4) {
      uint64_t offset = bench.rng.below(unsigned(kEntriesPerBlock));
      if (std::find(offsets.begin(), offsets.end(), offset) == offsets.end()) offsets.push_back(offset);
    }
    for (unsigned i = 0; i < 2; i++) bench.preload_near(block * kEntriesPerBlock + offsets[i], random_page(bench.rng));
    for (unsigned i = 0; i < 4; i++) {
      uint64_t page = block * kEntriesPerBlock + offsets[i];
      if (i >= 2) written.push_back(page);
      if (table.merged_blocks.count(block)) {
        bench.model.page(page).may_error = true;
        table.lost.push_back(page);
      } else {
        table.healthy.push_back(page);
      }
    }
  }
  if (ninth) table.regions.push_back({ninth_block, ninth_block + 1});
  table.add_faults();
  bench.start();
  table.write_each(written);
  table.read_each(table.healthy, 1);
  table.read_each(table.lost, 1);

  // One failed fill and one flush per damaged block
  std::vector<size_t> order(count);
  for (size_t i = 0; i < order.size(); i++) order[i] = i;
  for (size_t i = order.size() - 1; i > 0; i--) std::swap(order[i], order[bench.rng.below(unsigned(i + 1))]);
  if (ninth) order.push_back(count);
  for (size_t index : order) {
    auto [first, end] = table.regions[index];
    for (uint64_t block = first; block < end; block++) {
      uint64_t page = block * kEntriesPerBlock + bench.rng.below(unsigned(kEntriesPerBlock));
      table.mark_damaged(page);
      table.read_each({page}, 1);
      bench.command(MTC_OP_FLUSH);
    }
  }
  bench.run(2000);
  table.pop_log();
  table.check_pages(name);
  uint64_t damaged_blocks = 0;
  for (auto& [first, end] : table.regions) damaged_blocks += end - first;
  check_blocks_given_up(table, damaged_blocks);
  print_stats(bench, name);
}

TOP_TEST(damaged_table_eight_regions) { separate_regions(bench, false, "damaged_table_eight_regions"); }

TOP_TEST(damaged_table_ninth_region) { separate_regions(bench, true, "damaged_table_ninth_region"); }
