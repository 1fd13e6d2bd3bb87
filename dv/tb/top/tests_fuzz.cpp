#include <lz4.h>
#include <zlib.h>

#include <algorithm>

#include "mtc_regs.h"
#include "tests.h"

namespace {

struct Sequence {
  size_t token;          // stream offset of the token
  size_t offset_at = 0;  // stream offset of the match offset, 0 for the last sequence
  size_t output;         // output position at the match
};

// Walks a well-formed block and records where its fields sit
std::vector<Sequence> parse_block(const std::vector<uint8_t>& stream) {
  std::vector<Sequence> sequences;
  size_t in = 0, out = 0;
  while (in < stream.size()) {
    Sequence sequence;
    sequence.token = in;
    uint8_t token = stream[in++];
    size_t literals = token >> 4;
    if (literals == 15)
      for (uint8_t more = 255; more == 255 && in < stream.size();) literals += (more = stream[in++]);
    in += literals;
    out += literals;
    sequence.output = out;
    if (in >= stream.size()) {
      sequences.push_back(sequence);
      break;
    }
    sequence.offset_at = in;
    in += 2;
    size_t match = (token & 15) + 4;
    if ((token & 15) == 15)
      for (uint8_t more = 255; more == 255 && in < stream.size();) match += (more = stream[in++]);
    out += match;
    sequences.push_back(sequence);
  }
  return sequences;
}

// Zero offsets are rejected by the specification even where liblz4 copies from them
bool has_zero_offset(const std::vector<uint8_t>& stream) {
  for (auto& sequence : parse_block(stream))
    if (sequence.offset_at && sequence.offset_at + 1 < stream.size() && stream[sequence.offset_at] == 0 &&
        stream[sequence.offset_at + 1] == 0)
      return true;
  return false;
}

const char* kMutationNames[] = {"byte flip", "truncate", "zero offset", "offset before page", "literal overrun",
                                "match overrun", "no last literals", "trailing bytes", "length field"};
constexpr unsigned kMutations = 9;

std::vector<uint8_t> mutate(std::vector<uint8_t> stream, unsigned kind, Rng& rng) {
  auto sequences = parse_block(stream);
  std::vector<Sequence> matches;
  for (auto& sequence : sequences)
    if (sequence.offset_at) matches.push_back(sequence);
  switch (kind) {
    case 0:
      for (unsigned i = 0, n = 1 + rng.below(3); i < n; i++) stream[rng.below(unsigned(stream.size()))] ^= uint8_t(1 + rng.below(255));
      break;
    case 1:
      stream.resize(stream.size() - 1 - rng.below(std::min<unsigned>(40, unsigned(stream.size()) - 1)));
      break;
    case 2:
      if (!matches.empty()) {
        auto& match = matches[rng.below(unsigned(matches.size()))];
        stream[match.offset_at] = stream[match.offset_at + 1] = 0;
      }
      break;
    case 3:
      if (!matches.empty()) {
        auto& match = matches[rng.below(unsigned(matches.size()))];
        size_t offset = std::min<size_t>(65535, match.output + 1 + rng.below(64));
        stream[match.offset_at] = uint8_t(offset);
        stream[match.offset_at + 1] = uint8_t(offset >> 8);
      }
      break;
    case 4: {
      // Literal length far past the page
      auto& first = sequences.front();
      stream[first.token] |= 0xf0;
      std::vector<uint8_t> extension(18, 255);
      stream.insert(stream.begin() + long(first.token) + 1, extension.begin(), extension.end());
      break;
    }
    case 5:
      if (!matches.empty()) {
        auto& match = matches.back();
        stream[match.token] |= 0x0f;
        std::vector<uint8_t> extension(17, 255);
        extension.push_back(3);
        stream.insert(stream.begin() + long(match.offset_at) + 2, extension.begin(), extension.end());
      }
      break;
    case 6:
      if (!matches.empty()) stream.resize(matches.back().offset_at + 2);
      break;
    case 7:
      for (unsigned i = 0, n = 1 + rng.below(30); i < n; i++) stream.push_back(uint8_t(rng.next()));
      break;
    default: {
      // Extension bytes that never end inside the stream
      auto& first = sequences.front();
      stream[first.token] |= 0xf0;
      size_t at = first.token + 1;
      while (at < stream.size() && at < first.token + 200) stream[at++] = 255;
      break;
    }
  }
  if (stream.size() > kStreamMax) stream.resize(kStreamMax);
  if (stream.empty()) stream.push_back(0);
  return stream;
}

}  // namespace

// Malformed streams with a matching CRC: liblz4 decides accept or reject, and every read ends within the bound
TOP_TEST(far_malformed) {
  const unsigned count = unsigned(bench.args.num("count", 64));
  bench.clear_table();
  preload_near_range(bench, 0, 4);
  std::vector<std::shared_ptr<PageBytes>> sources;
  for (auto& page : corpus_pages())
    if (page.kind == PageClass::Elf || page.kind == PageClass::Python) sources.push_back(std::make_shared<PageBytes>(page.bytes));

  struct Case {
    uint64_t page;
    unsigned kind;
    bool accepted;
  };
  std::vector<Case> cases;
  uint64_t page_number = 1024;
  unsigned accepted = 0;
  for (unsigned i = 0; cases.size() < count && i < 20 * count; i++) {
    auto& source = *sources[bench.rng.below(unsigned(sources.size()))];
    std::vector<uint8_t> stream(LZ4_compressBound(4096));
    int length = LZ4_compress_default(reinterpret_cast<const char*>(source.data()),
                                      reinterpret_cast<char*>(stream.data()), 4096, int(stream.size()));
    if (length <= 0 || length > int(kStreamMax)) continue;
    stream.resize(size_t(length));
    unsigned kind = unsigned(cases.size()) % kMutations;
    auto bad = mutate(stream, kind, bench.rng);
    auto decoded = std::make_shared<PageBytes>();
    int result = LZ4_decompress_safe(reinterpret_cast<const char*>(bad.data()), reinterpret_cast<char*>(decoded->data()),
                                     int(bad.size()), 4096);
    Case entry{page_number++, kind, result == 4096 && !has_zero_offset(bad)};
    if (bench.args.has("list_cases"))
      tb_note("far_malformed: page %#llx %s, %zu bytes, liblz4 returns %d%s", (unsigned long long)entry.page,
              kMutationNames[kind], bad.size(), result, has_zero_offset(bad) ? ", zero offset" : "");
    bench.preload_stream(entry.page, bad, unsigned((bad.size() + 511) / 512));
    if (entry.accepted) {
      bench.model.set_content(entry.page, decoded);
      accepted++;
    } else {
      // Lines decoded before the fault may still be returned, and must then match what liblz4 decodes
      auto prefix = std::make_shared<PageBytes>();
      prefix->fill(0xa5);
      unsigned good = 0;
      for (unsigned target = 64; target <= 4096; target += 64) {
        PageBytes partial{};
        int got = LZ4_decompress_safe_partial(reinterpret_cast<const char*>(bad.data()),
                                              reinterpret_cast<char*>(partial.data()), int(bad.size()), int(target),
                                              4096);
        if (got < int(target)) break;
        memcpy(prefix->data(), partial.data(), target);
        good = target;
      }
      bench.model.set_content(entry.page, prefix);
      auto& info = bench.model.page(entry.page);
      info.may_error = true;
      info.quarantine_on_error = true;
      if (bench.args.has("list_cases")) tb_note("far_malformed: page %#llx decodes %u good bytes", (unsigned long long)entry.page, good);
    }
    cases.push_back(entry);
  }
  bench.start();
  bench.host.config.valid_percent = 100;
  bench.host.config.rready_percent = 100;

  uint64_t worst = 0;
  unsigned poisoned_pages = 0;
  uint64_t poisoned_lines = 0;
  std::vector<uint64_t> worst_by_kind(kMutations, 0);
  for (auto& entry : cases) {
    auto read = line_read(1, entry.page, 0, 64);
    bench.host.push(read);
    bench.drain();
    uint64_t took = read->done_cycle - read->accept_cycle;
    worst = std::max(worst, took);
    worst_by_kind[entry.kind] = std::max(worst_by_kind[entry.kind], took);
    poisoned_pages += read->poisoned_beats() == 64;
    poisoned_lines += read->poisoned_beats();
    if (!entry.accepted) {
      TB_CHECK(read->poisoned_beats() > 0, "rejected stream (%s) on page %#llx came back without poison",
               kMutationNames[entry.kind], (unsigned long long)entry.page);
      bench.model.page(entry.page).quarantined_since = std::min(bench.model.page(entry.page).quarantined_since, bench.cycle);
    }
    TB_CHECK(took <= 1200, "malformed stream (%s) on page %#llx took %llu cycles from AR to the last beat",
             kMutationNames[entry.kind], (unsigned long long)entry.page, (unsigned long long)took);
  }
  for (unsigned kind = 0; kind < kMutations; kind++)
    tb_note("far_malformed: %-18s worst AR to last beat %llu cycles", kMutationNames[kind],
            (unsigned long long)worst_by_kind[kind]);
  auto counters = bench.read_counters();
  tb_note("far_malformed: %zu streams, %u accepted by liblz4, %u fully poisoned, %llu poisoned lines, worst %llu cycles "
          "(bound 1,200), FMT %u CRC %u JOB_TIMEOUT %u",
          cases.size(), accepted, poisoned_pages, (unsigned long long)poisoned_lines, (unsigned long long)worst, counters[MTC_CNT_FMT],
          counters[MTC_CNT_CRC], counters[MTC_CNT_JOB_TIMEOUT]);
  TB_CHECK(counters[MTC_CNT_FMT] + counters[MTC_CNT_CRC] + counters[MTC_CNT_JOB_TIMEOUT] >= cases.size() - accepted,
           "fewer errors counted than streams rejected");
  print_stats(bench, "far_malformed");
  bench.audit();
}
