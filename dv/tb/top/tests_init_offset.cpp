#include "mtc_regs.h"
#include "tests.h"

namespace {

constexpr uint64_t kTableLine = 0x10000;
constexpr uint64_t kGuardBytes = 256;

uint8_t table_pattern(uint64_t addr, unsigned round) { return uint8_t(0x80 | ((addr ^ (round * 0x35)) & 0x7f)); }

}  // namespace

// INIT with the table base at every 16-byte offset within a line and page counts that end anywhere in a line.
// The near memory in and around the table holds a pattern, and INIT must zero exactly the entries of pages 0 to
// PAGE_COUNT - 1. The first and last pages are then written and read through the host port.
TOP_TEST(init_table_offset) {
  Layout& l = bench.model.layout;
  const std::vector<uint64_t> offsets = {0, 16, 32, 48};
  const std::vector<uint64_t> counts = {1, 2, 3, 4, 5, 27, 28, 29, 300};
  l.page_count = 1;
  l.table_base = kTableLine;
  bench.start();

  std::vector<std::string> failures;
  unsigned round = 0;
  for (uint64_t offset : offsets)
    for (uint64_t count : counts) {
      round++;
      bench.enable(false);
      l.table_base = kTableLine + offset;
      l.page_count = count;
      bench.apb_write(MTC_PAGE_COUNT, uint32_t(count));
      bench.apb_write(MTC_TABLE_BASE_LO, uint32_t(l.table_base));
      bench.apb_write(MTC_TABLE_BASE_HI, uint32_t(l.table_base >> 32));

      // Pattern over the table and its neighbourhood
      const uint64_t table_end = l.table_base + 16 * count;
      const uint64_t low = kTableLine - kGuardBytes, high = ((table_end + 63) & ~63ULL) + kGuardBytes;
      for (uint64_t addr = low; addr < high; addr++) {
        uint8_t byte = table_pattern(addr, round);
        bench.near.poke(addr, &byte, 1);
      }

      // Every byte INIT strobes must belong to an entry
      uint64_t stray_bytes = 0, first_stray = 0;
      bench.near.on_write_burst = [&](uint8_t id, uint64_t addr, unsigned len,
                                      const std::vector<std::vector<uint8_t>>& strobe, unsigned&, bool&) {
        if ((id >> 6) != 0) return;
        for (unsigned beat = 0; beat <= len; beat++)
          for (unsigned i = 0; i < 64; i++) {
            uint64_t byte_addr = addr + 64 * beat + i;
            if (!strobe[beat][i] || (byte_addr >= l.table_base && byte_addr < table_end)) continue;
            if (!stray_bytes) first_stray = byte_addr;
            stray_bytes++;
          }
      };
      uint32_t status = bench.command(MTC_OP_INIT);
      bench.near.on_write_burst = nullptr;

      std::vector<std::string> problems;
      if (status & MTC_CMD_STATUS_ERROR)
        problems.push_back("INIT ended with an error (CMD_STATUS " + std::to_string(status) + ")");
      if (stray_bytes) {
        char text[100];
        snprintf(text, sizeof text, "INIT strobed %llu bytes outside the table, first at %#llx",
                 (unsigned long long)stray_bytes, (unsigned long long)first_stray);
        problems.push_back(text);
      }
      uint64_t below = 0, inside = 0, above = 0, first_bad = 0;
      for (uint64_t addr = low; addr < high; addr++) {
        uint8_t byte = 0;
        bench.near.peek(addr, &byte, 1);
        bool in_table = addr >= l.table_base && addr < table_end;
        if (byte == (in_table ? 0 : table_pattern(addr, round))) continue;
        if (!(below + inside + above)) first_bad = addr;
        (addr < l.table_base ? below : in_table ? inside : above)++;
      }
      if (below + inside + above) {
        char text[160];
        snprintf(text, sizeof text, "%llu bytes wrong below the table, %llu inside, %llu above, first at %#llx",
                 (unsigned long long)below, (unsigned long long)inside, (unsigned long long)above,
                 (unsigned long long)first_bad);
        problems.push_back(text);
      }
      if (!problems.empty()) {
        char text[64];
        snprintf(text, sizeof text, "TABLE_BASE %#llx PAGE_COUNT %llu: ", (unsigned long long)l.table_base,
                 (unsigned long long)count);
        std::string line = text;
        for (size_t i = 0; i < problems.size(); i++) line += (i ? ", " : "") + problems[i];
        failures.push_back(line);
        tb_note("init_table_offset: %s", failures.back().c_str());
        continue;
      }

      // The pages work: first and last written, read back with a middle page and one past the end
      bench.model.forget_history();
      bench.enable(true);
      const uint64_t last = count - 1;
      bench.host.push(line_write(bench.rng, 1, 0, unsigned(round % 64), 2 - (round % 64 == 63)));
      bench.host.push(line_write(bench.rng, 2, last, unsigned((round * 7) % 60), 4));
      bench.drain();
      bench.host.push(line_read(3, 0, 0, 64));
      bench.host.push(line_read(4, last, 0, 64));
      bench.host.push(line_read(5, count / 2, 0, 64));
      bench.host.push(line_read(6, count, 0, 1));
      bench.drain();
      bench.audit();
    }

  std::string text;
  for (auto& failure : failures) text += "\n  " + failure;
  TB_CHECK(failures.empty(), "%zu of %u INIT runs wrote outside the table or left an entry unwritten:%s",
           failures.size(), round, text.c_str());
  print_stats(bench, "init_table_offset");
}
