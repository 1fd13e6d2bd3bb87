#include "mtc_regs.h"
#include "races.h"

namespace {

// Planned reset cases: eight NEAR pages that all want to be demoted and sixteen ZERO pages for the zero fills
// after the restore. The run stops at the first demotion frame read, while that demotion holds the compressor.
constexpr uint64_t kResetNearPages = 8, kResetZeroFirst = 64, kResetZeroPages = 16;

void start_demotions(Bench& bench) {
  Layout& l = bench.model.layout;
  l.page_count = 128;
  l.frame_count = 32;
  bench.clear_table();
  auto contents = compressible_corpus(unsigned(kResetNearPages), 0, 2400);
  FrameReads reads;
  for (uint64_t page = 0; page < kResetNearPages; page++)
    reads.page_of_frame[bench.preload_near(page, contents[page])] = page;
  for (uint64_t page = kResetZeroFirst; page < kResetZeroFirst + kResetZeroPages; page++) bench.preload_zero(page);
  bench.start();
  reads.attach(bench);
  set_policy(bench, uint32_t(l.frame_count + 1), uint32_t(l.frame_count + 1), 0, 0x100000, 0x100000);
  bench.enable(true, true);
  bench.run_until([&] { return !reads.order.empty(); }, 20000, "the first demotion frame read");
  bench.near.on_ar = nullptr;
}

bool save_refused(uint32_t status) {
  return (status & MTC_CMD_STATUS_ERROR) &&
         ((status & MTC_CMD_STATUS_META_MASK) >> MTC_CMD_STATUS_META_SHIFT) == MTC_CMD_STATUS_META_RETRY;
}

// Reset, RESTORE, then every page reads back, zero fills take the free frames, and every page reads back again
void restore_and_read_back(Bench& bench, const char* name, uint32_t free_saved) {
  bench.reset();
  bench.run(2);
  bench.program_layout();
  uint32_t status = bench.command(MTC_OP_RESTORE);
  TB_CHECK(!(status & MTC_CMD_STATUS_ERROR), "%s: RESTORE ended with an error (CMD_STATUS %#x)", name, status);
  bench.enable(true);
  bench.run(100);
  std::string states;
  for (uint64_t page = 0; page < kResetNearPages; page++) {
    EntryFields entry = unpack_fields(bench.read_raw_entry(page));
    states += " " + std::to_string(page) + ":" + state_name(entry.state);
    if (entry.state == kNear) states += "@" + std::to_string(entry.frame);
  }
  uint32_t free_restored = bench.apb_read(MTC_FREE_FRAMES);
  tb_note("%s: table after the restore:%s, FREE_FRAMES %u", name, states.c_str(), free_restored);
  TB_CHECK(free_restored == free_saved, "%s: FREE_FRAMES %u after the restore, %u at the save", name, free_restored,
           free_saved);

  for (uint64_t page = 0; page < kResetNearPages; page++) bench.host.push(line_read(uint8_t(page), page, 0, 64));
  bench.drain(200000);
  for (uint64_t page = kResetZeroFirst; page < kResetZeroFirst + kResetZeroPages; page++)
    bench.host.push(line_write(bench.rng, uint8_t(page & 15), page, 0, 64));
  bench.drain(200000);
  for (uint64_t page = 0; page < kResetNearPages; page++) bench.host.push(line_read(uint8_t(page), page, 0, 64));
  bench.drain(200000);
  expect_log_codes(bench, name, {});
  bench.audit();
  print_stats(bench, name);
}

}  // namespace

// The older planned reset order: FLUSH with the block enabled, ENABLE cleared, the jobs in flight left to finish,
// SAVE. A demotion holds the compressor when the FLUSH starts, so it commits after the flush has passed its set, and
// the SAVE must be refused. Software then flushes again and the second SAVE is accepted.
TOP_TEST(planned_reset_in_flight) {
  const char* name = "planned_reset_in_flight";
  start_demotions(bench);
  bench.run(bench.args.num("flush_delay", 0));

  uint32_t committed_at_flush = read_counter(bench, MTC_CNT_DEMOTION);
  uint32_t status = bench.command(MTC_OP_FLUSH);
  TB_CHECK(!(status & MTC_CMD_STATUS_ERROR), "FLUSH ended with an error (CMD_STATUS %#x)", status);
  uint32_t committed_after_flush = read_counter(bench, MTC_CNT_DEMOTION);
  bench.enable(false);
  bench.run(8000);
  uint32_t committed_at_save = read_counter(bench, MTC_CNT_DEMOTION);
  bool busy_at_save = bench.apb_read(MTC_STATUS) & MTC_STATUS_JOBS_BUSY;
  status = bench.command(MTC_OP_SAVE);
  tb_note("%s: DEMOTION %u at the FLUSH, %u when it ended, %u at the SAVE, JOBS_BUSY %d, CMD_STATUS %#x", name,
          committed_at_flush, committed_after_flush, committed_at_save, int(busy_at_save), status);
  TB_CHECK(!busy_at_save, "a job was still in flight at the SAVE, so the refusal would not show the flush rule");
  TB_CHECK(committed_at_save > committed_at_flush, "no demotion committed after the FLUSH started, so the case was "
           "not reached");
  TB_CHECK(save_refused(status), "SAVE after entries were dirtied behind the FLUSH was not refused (CMD_STATUS %#x)",
           status);

  // Retry after another flush
  status = bench.command(MTC_OP_FLUSH);
  TB_CHECK(!(status & MTC_CMD_STATUS_ERROR), "second FLUSH ended with an error (CMD_STATUS %#x)", status);
  status = bench.command(MTC_OP_SAVE);
  TB_CHECK(!(status & MTC_CMD_STATUS_ERROR), "SAVE after the second FLUSH ended with an error (CMD_STATUS %#x)",
           status);
  uint32_t free_saved = check_saved_allocator(bench, name);
  restore_and_read_back(bench, name, free_saved);
}

// The documented order under the same traffic: ENABLE cleared while the demotion runs, STATUS.JOBS_BUSY polled
// until it clears, FLUSH, SAVE. The first SAVE must be accepted.
TOP_TEST(planned_reset_documented) {
  const char* name = "planned_reset_documented";
  start_demotions(bench);

  uint32_t committed_at_disable = read_counter(bench, MTC_CNT_DEMOTION);
  bench.enable(false);
  bool busy_at_disable = bench.apb_read(MTC_STATUS) & MTC_STATUS_JOBS_BUSY;
  TB_CHECK(busy_at_disable, "no job in flight when ENABLE was cleared, so the case was not reached");
  wait_jobs_idle(bench, 200000);
  uint32_t committed_idle = read_counter(bench, MTC_CNT_DEMOTION);
  uint32_t status = bench.command(MTC_OP_FLUSH);
  TB_CHECK(!(status & MTC_CMD_STATUS_ERROR), "FLUSH ended with an error (CMD_STATUS %#x)", status);
  status = bench.command(MTC_OP_SAVE);
  tb_note("%s: DEMOTION %u when ENABLE was cleared, %u once the jobs were idle, SAVE CMD_STATUS %#x", name,
          committed_at_disable, committed_idle, status);
  TB_CHECK(committed_idle > committed_at_disable, "no demotion committed after ENABLE was cleared");
  TB_CHECK(!(status & MTC_CMD_STATUS_ERROR), "SAVE in the documented order ended with an error (CMD_STATUS %#x)",
           status);
  uint32_t free_saved = check_saved_allocator(bench, name);
  restore_and_read_back(bench, name, free_saved);
}

// SAVE written right after ENABLE is cleared, while the demotion still holds the compressor, must be refused. The
// documented order then completes the planned reset.
TOP_TEST(save_job_in_flight) {
  const char* name = "save_job_in_flight";
  start_demotions(bench);

  bench.enable(false);
  uint32_t committed_at_save = read_counter(bench, MTC_CNT_DEMOTION);
  bool busy_at_save = bench.apb_read(MTC_STATUS) & MTC_STATUS_JOBS_BUSY;
  uint32_t status = bench.command(MTC_OP_SAVE);
  tb_note("%s: DEMOTION %u at the SAVE, JOBS_BUSY %d, CMD_STATUS %#x", name, committed_at_save, int(busy_at_save),
          status);
  TB_CHECK(busy_at_save, "no job in flight at the SAVE, so the case was not reached");
  TB_CHECK(save_refused(status), "SAVE with a job in flight was not refused (CMD_STATUS %#x)", status);

  wait_jobs_idle(bench, 200000);
  status = bench.command(MTC_OP_FLUSH);
  TB_CHECK(!(status & MTC_CMD_STATUS_ERROR), "FLUSH ended with an error (CMD_STATUS %#x)", status);
  status = bench.command(MTC_OP_SAVE);
  TB_CHECK(!(status & MTC_CMD_STATUS_ERROR), "SAVE once idle and flushed ended with an error (CMD_STATUS %#x)",
           status);
  uint32_t free_saved = check_saved_allocator(bench, name);
  restore_and_read_back(bench, name, free_saved);
}
