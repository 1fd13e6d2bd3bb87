#include <lz4.h>

#include <algorithm>
#include <set>

#include "mtc_regs.h"
#include "races.h"
#include "stream_cases.h"

namespace {

constexpr uint64_t kStreamBound = 1200;

struct CodeClass {
  unsigned counter;
  uint32_t irq;
};

CodeClass code_class(unsigned code) {
  if (code == MTC_ERR_CRC) return {MTC_CNT_CRC, MTC_IRQ_CRC};
  if (code == MTC_ERR_FAR_SLVERR) return {MTC_CNT_FAR_SLVERR, MTC_IRQ_FAR_SLVERR};
  return {MTC_CNT_FMT, MTC_IRQ_FMT};
}

bool format_code(unsigned code) { return code != MTC_ERR_CRC && code != MTC_ERR_FAR_SLVERR; }

}  // namespace

// Every decoder error code from crafted far streams: poison, one log entry, the counter and the quarantine
TOP_TEST(decoder_errors) {
  auto cases = read_stream_cases(bench.args.str("cases", "dv/cases"));

  // +case=NAME runs one stream alone
  std::string only = bench.args.str("case", "");
  cases.erase(std::remove_if(cases.begin(), cases.end(),
                             [&](const StreamCase& entry) { return !only.empty() && entry.name != only; }),
              cases.end());
  TB_CHECK(!cases.empty(), "decoder_errors: no stream case left to run");

  // One stream per code at least
  std::set<unsigned> required = {MTC_ERR_CRC,         MTC_ERR_FMT_ZERO_OFFSET, MTC_ERR_FMT_OFFSET_RANGE,
                                 MTC_ERR_FMT_LITERAL_OVER, MTC_ERR_FMT_MATCH_OVER, MTC_ERR_FMT_INPUT_OVER,
                                 MTC_ERR_FMT_END_RULE, MTC_ERR_FMT_SHORT, MTC_ERR_FAR_SLVERR};
  if (only.empty()) {
    for (auto& entry : cases) required.erase(entry.code);
    for (unsigned code : required) tb_fail("decoder_errors: no stream case for code %u", code);
  }

  bench.clear_table();
  preload_near_range(bench, 0, 4);
  std::vector<PreloadedFar> loaded;
  uint64_t page = 64;
  for (auto& entry : cases) {
    PageBytes decoded{};
    int result = LZ4_decompress_safe(reinterpret_cast<const char*>(entry.stream.data()),
                                     reinterpret_cast<char*>(decoded.data()), int(entry.stream.size()), 4096);

    // liblz4 must agree that the stream is broken, except where the specification is stricter
    if (format_code(entry.code) && entry.code != MTC_ERR_FMT_ZERO_OFFSET)
      TB_CHECK(result != 4096, "%s: liblz4 decodes the whole page", entry.name.c_str());
    if (!format_code(entry.code))
      TB_CHECK(result == 4096, "%s: liblz4 returns %d for a stream that must be legal", entry.name.c_str(), result);

    // Lines before the fault come from liblz4 on the legal head of the stream
    auto expected = std::make_shared<PageBytes>();
    expected->fill(0xa5);
    if (entry.good_bytes) {
      std::vector<uint8_t> head(8192);
      int got = LZ4_decompress_safe(reinterpret_cast<const char*>(entry.good_stream.data()),
                                    reinterpret_cast<char*>(head.data()), int(entry.good_stream.size()),
                                    int(head.size()));
      TB_CHECK(got >= int(entry.good_bytes), "%s: liblz4 decodes %d bytes of the head, the case says %u",
               entry.name.c_str(), got, entry.good_bytes);
      memcpy(expected->data(), head.data(), std::min<size_t>(entry.good_bytes, 4096));
    }

    loaded.push_back(bench.preload_stream(page, entry.stream, unsigned((entry.stream.size() + 511) / 512),
                                          !entry.bad_crc));
    if (entry.far_slverr_beat >= 0) {
      TB_CHECK(32 * size_t(entry.far_slverr_beat) < entry.stream.size(), "%s: beat %d is past the stream",
               entry.name.c_str(), entry.far_slverr_beat);
      MemFault fault;
      fault.low = uint64_t(loaded.back().sector) * kSectorBytes + 32 * unsigned(entry.far_slverr_beat);
      fault.high = fault.low + 32;
      bench.far.faults.push_back(fault);
    }
    bench.model.set_content(page, expected);
    auto& info = bench.model.page(page);
    info.may_error = true;
    info.quarantine_on_error = true;
    page++;
  }
  bench.start();
  bench.host.config.rready_percent = 100;

  std::map<unsigned, unsigned> raised;
  std::vector<std::string> wrong;
  for (size_t i = 0; i < cases.size(); i++) {
    auto& entry = cases[i];
    const char* name = entry.name.c_str();
    uint64_t target = loaded[i].page;
    bench.apb_write(MTC_IRQ_STATUS, MTC_IRQ_ALL);
    auto before = bench.read_counters();

    // Whole page in one burst
    auto read = line_read(1, target, 0, 64);
    bench.host.push(read);
    bench.drain();
    uint64_t took = read->done_cycle - read->accept_cycle;
    TB_CHECK(took <= kStreamBound, "%s: %llu cycles from AR to the last beat", name, (unsigned long long)took);

    // Lines of the faulting sequence and after it are poisoned. Lines before it come back only if the
    // decoder had written them when it found the fault, so they are a run of data from line 0 followed by
    // poison. Their data is checked by the model. Wrong lines and a wrong code are noted and the other checks
    // go on, so one run shows every stream that breaks a rule.
    unsigned good_lines = format_code(entry.code) ? entry.good_bytes / 64 : 0;
    unsigned data_lines = 0, wrong_lines = 0;
    while (data_lines < 64 && !read->rpoison[data_lines] && read->rresp[data_lines] == kOkay) data_lines++;
    for (unsigned line = data_lines; line < 64; line++)
      wrong_lines += !(read->rpoison[line] && read->rresp[line] == kSlverr);
    if (data_lines > good_lines || wrong_lines)
      wrong.push_back(entry.name + ": lines 0 to " + std::to_string(data_lines) + " (exclusive) with data and " +
                      std::to_string(wrong_lines) + " later lines not poisoned, the fault starts in line " +
                      std::to_string(good_lines));

    // One log entry with the page and the code, and its counter and interrupt
    auto after = bench.read_counters();
    auto log = bench.pop_log();
    TB_CHECK(log.size() == 1, "%s: %zu log entries", name, log.size());
    if (log[0].code != entry.code)
      wrong.push_back(entry.name + ": logged code " + std::to_string(log[0].code) + ", expected " +
                      std::to_string(entry.code) + " (" + entry.code_name + ")");
    TB_CHECK(log[0].page == target && log[0].source == MTC_SRC_MIGRATE && log[0].quarantined,
             "%s: logged page %#llx source %u quarantined %d", name, (unsigned long long)log[0].page,
             log[0].source, log[0].quarantined);
    CodeClass kind = code_class(log[0].code);
    for (unsigned n = MTC_CNT_META_CORR; n <= MTC_CNT_RETIRED; n++) {
      uint32_t step = n == kind.counter ? 1 : 0;
      TB_CHECK(after[n] == before[n] + step, "%s: counter %u went from %u to %u", name, n, before[n], after[n]);
    }
    uint32_t irq = bench.apb_read(MTC_IRQ_STATUS) & ~MTC_IRQ_CMD_DONE;
    TB_CHECK(irq == kind.irq, "%s: IRQ_STATUS %#x, expected %#x", name, irq, kind.irq);

    // The page is QUARANTINED, so later requests fail at once
    auto again = line_read(2, target, 0, 64);
    auto write = line_write(bench.rng, 3, target, 5, 1);
    bench.host.push(again);
    bench.host.push(write);
    bench.drain();
    TB_CHECK(again->poisoned_beats() == 64, "%s: %u of 64 lines poisoned on the second read", name,
             again->poisoned_beats());
    TB_CHECK(write->bresp == kSlverr, "%s: write after the error answered %u", name, write->bresp);
    TB_CHECK(bench.pop_log().empty(), "%s: requests to the QUARANTINED page were logged", name);
    raised[log[0].code]++;
    tb_note("decoder_errors: %-34s %4zu bytes, code %2u, %2u of %2u lines before the fault with data, AR to last "
            "beat %llu cycles",
            name, entry.stream.size(), log[0].code, data_lines, good_lines, (unsigned long long)took);
  }

  // Every page QUARANTINED in the table
  uint32_t status = bench.command(MTC_OP_FLUSH);
  TB_CHECK(!(status & MTC_CMD_STATUS_ERROR), "FLUSH ended with an error (CMD_STATUS %#x)", status);
  for (auto& far : loaded) {
    SecdedResult decoded = secded_decode(bench.read_raw_entry(far.page));
    TB_CHECK(decoded.kind == SecdedResult::kClean, "page %#llx entry has syndrome %#x",
             (unsigned long long)far.page, decoded.syndrome);
    EntryFields fields = unpack_fields(decoded.corrected);
    TB_CHECK(fields.state == kQuarantined, "page %#llx is %s after its stream error", (unsigned long long)far.page,
             state_name(fields.state));
  }
  tb_note("decoder_errors: %zu streams, %zu codes raised, every page QUARANTINED", cases.size(), raised.size());
  for (auto& text : wrong) tb_note("decoder_errors: %s", text.c_str());
  TB_CHECK(wrong.empty(), "%zu findings on the lines or codes of the streams", wrong.size());
  print_stats(bench, "decoder_errors");
  bench.audit(false);
}
