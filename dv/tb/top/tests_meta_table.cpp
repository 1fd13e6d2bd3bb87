#include "mtc_regs.h"
#include "tests.h"

// INIT with the table base at every 16-byte slot of a line, for tables of one line up to several, and across a
// 4 KiB boundary. Exactly the entries of pages 0 to PAGE_COUNT - 1 must be zeroed and every byte around them kept.
TOP_TEST(init_table_sweep) {
  Layout& l = bench.model.layout;
  l.page_count = 64;
  l.frame_count = 64;
  bench.clear_table();
  bench.start();
  bench.enable(false);

  const uint64_t max_count = bench.args.num("max_count", 72);
  unsigned runs = 0, bad_runs = 0;
  for (uint64_t line_base : {uint64_t(0x10000), uint64_t(0x10f80)}) {
    for (uint64_t offset = 0; offset < 64; offset += 16) {
      for (uint64_t count = 1; count <= max_count; count++) {
        const uint64_t base = line_base + offset;
        const uint64_t end = base + 16 * count;
        const uint64_t low = line_base - 128, high = ((end + 63) & ~63ULL) + 128;
        const uint8_t old = uint8_t(0xa5 ^ count);
        bench.near.fill(low, old, high - low);

        bench.apb_write(MTC_PAGE_COUNT, uint32_t(count));
        bench.apb_write(MTC_TABLE_BASE_LO, uint32_t(base));
        bench.apb_write(MTC_TABLE_BASE_HI, uint32_t(base >> 32));
        uint32_t status = bench.command(MTC_OP_INIT);
        TB_CHECK(!(status & MTC_CMD_STATUS_ERROR), "INIT at %#llx for %llu pages ended with CMD_STATUS %#x",
                 (unsigned long long)base, (unsigned long long)count, status);

        unsigned wrong = 0;
        uint64_t first_wrong = 0;
        for (uint64_t addr = low; addr < high; addr++) {
          uint8_t byte;
          bench.near.peek(addr, &byte, 1);
          uint8_t expected = (addr >= base && addr < end) ? 0 : old;
          if (byte != expected) {
            if (!wrong) first_wrong = addr;
            wrong++;
          }
        }
        if (wrong) {
          tb_note("init_table_sweep: base %#llx, %llu pages: %u bytes wrong, first at %#llx", (unsigned long long)base,
                  (unsigned long long)count, wrong, (unsigned long long)first_wrong);
          bad_runs++;
        }
        runs++;
      }
    }
  }
  TB_CHECK(bad_runs == 0, "%u of %u INIT runs wrote outside their table or missed entries", bad_runs, runs);
  tb_note("init_table_sweep: %u INIT runs, each zeroed exactly its own entries", runs);
}

// Write-backs fail for good in eight separate regions of the table, one block at a time. Each region must stay
// one run of failed blocks, whatever order its blocks fail in, so every block between the regions keeps working.
// A ninth region then joins its nearest run and costs the blocks in between, and INIT brings every block back.
TOP_TEST(meta_wb_failed_runs) {
  Layout& l = bench.model.layout;
  l.page_count = 8192;
  l.frame_count = 256;
  // Table block 15 is block 0x100, so the region of blocks 14 and 15 lies across a large aligned boundary
  l.table_base = bench.args.num("table_base", 0xf1000);
  bench.clear_table();

  const uint64_t blocks = l.page_count / 256;
  auto failing_page = [](uint64_t block) { return block * 256 + block; };
  auto healthy_page = [](uint64_t block) { return block * 256 + 100 + block; };

  // Runs [1, 2], [4], [6, 8], [11], [14, 15], [18], [21, 23] and [27]. Blocks 6, 14, 21 and 22 extend a run
  // downwards, and every slot is in use from block 2 on.
  const std::vector<uint64_t> order = {1, 7, 11, 23, 4, 6, 15, 18, 27, 2, 8, 22, 14, 21};
  const uint64_t ninth = 30;
  const std::set<uint64_t> lost = {28, 29};
  const uint64_t second_page = 11 * 256 + 200;

  std::set<uint64_t> failed(order.begin(), order.end());
  for (uint64_t block = 0; block < blocks; block++) {
    bench.preload_near(healthy_page(block), random_page(bench.rng));
    if (failed.count(block) || block == ninth) bench.preload_near(failing_page(block), random_page(bench.rng));
  }
  bench.preload_near(second_page, random_page(bench.rng));
  bench.start();

  std::vector<uint64_t> fault_pages;
  for (uint64_t block : failed) fault_pages.push_back(failing_page(block));
  fault_pages.push_back(failing_page(ninth));
  fault_pages.push_back(second_page);
  for (uint64_t page : fault_pages) {
    MemFault fault;
    fault.kind = MemFault::kSlverr;
    fault.on_read = false;
    fault.on_write = true;
    fault.low = l.entry_addr(page);
    fault.high = fault.low + 16;
    bench.near.faults.push_back(fault);
  }

  // One block at a time: a dirty entry, then a FLUSH whose write-back fails four times
  std::set<uint64_t> logged;
  auto fail_block = [&](uint64_t block) {
    bench.host.push(line_write(bench.rng, 1, failing_page(block), 0, 1));
    if (block == 11) bench.host.push(line_write(bench.rng, 2, second_page, 0, 1));
    bench.drain();
    for (uint64_t page = block * 256; page < block * 256 + 256; page++) bench.model.page(page).may_error = true;
    bench.command(MTC_OP_FLUSH);
    for (auto& entry : bench.pop_log()) {
      TB_CHECK(entry.code == MTC_ERR_META_WB_SLVERR, "block %llu: unexpected log code %u page %#llx",
               (unsigned long long)block, entry.code, (unsigned long long)entry.page);
      logged.insert(entry.page);
    }
    TB_CHECK(logged.count(failing_page(block)) || logged.count(second_page), "block %llu: no ErrMetaWbSlverr report",
             (unsigned long long)block);
  };
  for (uint64_t block : order) fail_block(block);

  // Every healthy block reads and writes as before, and every failed block answers with an error
  bool joined = false;
  auto gone = [&](uint64_t block) { return failed.count(block) || (joined && lost.count(block)); };
  auto check_pages = [&](const char* when) {
    for (uint64_t block = 0; block < blocks; block++) {
      if (gone(block)) {
        bench.model.page(healthy_page(block)).may_error = true;
        bench.model.page(healthy_page(block)).quarantined_since = bench.cycle;
      }
    }
    for (uint64_t block : failed) bench.model.page(failing_page(block)).quarantined_since = bench.cycle;
    bench.run(4);
    for (uint64_t block = 0; block < blocks; block++) {
      bench.host.push(line_read(3, healthy_page(block), 0, 64));
      if (!gone(block)) bench.host.push(line_write(bench.rng, 4, healthy_page(block), 5, 1));
    }
    for (uint64_t block : failed) bench.host.push(line_read(5, failing_page(block), 0, 1));
    bench.drain();
    tb_note("meta_wb_failed_runs: pages of %zu blocks checked %s", size_t(blocks), when);
  };
  check_pages("with eight runs");

  // A ninth region joins run [27], its nearest
  fail_block(ninth);
  failed.insert(ninth);
  joined = true;
  for (uint64_t block : lost)
    for (uint64_t page = block * 256; page < block * 256 + 256; page++) bench.model.page(page).may_error = true;
  check_pages("after the ninth region");

  // INIT forgets the failed blocks
  bench.near.faults.clear();
  bench.enable(false);
  uint32_t status = bench.command(MTC_OP_INIT, 0, 400000);
  TB_CHECK(!(status & MTC_CMD_STATUS_ERROR), "INIT ended with an error (CMD_STATUS %#x)", status);
  bench.model.forget_history();
  std::vector<uint64_t> back;
  for (uint64_t block : failed) back.push_back(failing_page(block));
  for (uint64_t block : lost) back.push_back(healthy_page(block));
  for (uint64_t page : back) {
    PageInfo& info = bench.model.page(page);
    info.quarantined_since = ~0ULL;
    info.may_error = false;
    bench.model.set_content(page, nullptr);
  }
  bench.enable(true);
  for (uint64_t page : back) bench.host.push(line_read(6, page, 0, 64));
  bench.drain();
  for (uint64_t page : back) bench.host.push(line_write(bench.rng, 7, page, 3, 1));
  bench.drain();
  for (uint64_t page : back) bench.host.push(line_read(8, page, 0, 64));
  bench.drain();
  auto log = bench.pop_log();
  TB_CHECK(log.empty(), "%zu error reports after INIT, the first with code %u", log.size(),
           log.empty() ? 0u : log[0].code);
  print_stats(bench, "meta_wb_failed_runs");
}
