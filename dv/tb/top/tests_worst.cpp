#include <lz4.h>
#include <zlib.h>

#include "mtc_regs.h"
#include "tests.h"

namespace {

// One literal, then 4-byte matches with no literals, then the literal tail the end rules ask for
std::vector<uint8_t> minimum_sequences(Rng& rng, const std::function<unsigned(unsigned)>& offset_of) {
  std::vector<uint8_t> stream;
  auto put_offset = [&](unsigned offset) {
    stream.push_back(uint8_t(offset));
    stream.push_back(uint8_t(offset >> 8));
  };

  stream.push_back(0x10);
  stream.push_back(uint8_t(1 + rng.below(255)));
  put_offset(offset_of(0));
  unsigned produced = 1 + 4;

  // No match may start in the last 12 bytes of the page
  unsigned index = 1;
  while (produced + 12 < kPageBytes) {
    stream.push_back(0x00);
    put_offset(offset_of(index++));
    produced += 4;
  }

  unsigned tail = kPageBytes - produced;
  if (tail >= 15) {
    stream.push_back(0xf0);
    stream.push_back(uint8_t(tail - 15));
  } else {
    stream.push_back(uint8_t(tail << 4));
  }
  for (unsigned i = 0; i < tail; i++) stream.push_back(uint8_t(rng.next()));
  return stream;
}

unsigned count_matches(const std::vector<uint8_t>& stream) {
  // Every token but the last is followed by an offset
  unsigned matches = 0;
  size_t in = 0;
  while (in < stream.size()) {
    uint8_t token = stream[in++];
    size_t literals = token >> 4;
    if (literals == 15)
      for (uint8_t more = 255; more == 255;) literals += (more = stream[in++]);
    in += literals;
    if (in >= stream.size()) break;
    TB_CHECK(stream[in] || stream[in + 1], "worst stream carries a zero offset");
    in += 2;
    matches++;
    if ((token & 15) == 15)
      for (uint8_t more = 255; more == 255;) more = stream[in++];
  }
  return matches;
}

struct WorstCase {
  const char* name;
  std::vector<uint8_t> stream;
  uint64_t page;
  PreloadedFar loaded;
};

}  // namespace

// Streams of nothing but minimum sequences, read cold at 60 cycles of near and far latency
TOP_TEST(worst_streams) {
  const uint64_t bound = bench.args.num("bound", 1200);
  bench.clear_table();
  preload_near_range(bench, 0, 4);

  std::vector<WorstCase> cases;
  uint64_t next_page = 512;
  for (unsigned copy = 0; copy < 2; copy++) {
    cases.push_back({"offsets 1 to 15", minimum_sequences(bench.rng, [](unsigned i) { return 1 + i % 15; }),
                     next_page++, {}});
    cases.push_back({"offset 1", minimum_sequences(bench.rng, [](unsigned) { return 1u; }), next_page++, {}});
  }

  // liblz4 is the judge of each stream and gives the page the model expects
  for (auto& worst : cases) {
    auto page = std::make_shared<PageBytes>();
    int decoded = LZ4_decompress_safe(reinterpret_cast<const char*>(worst.stream.data()),
                                      reinterpret_cast<char*>(page->data()), int(worst.stream.size()), 4096);
    TB_CHECK(decoded == 4096, "%s stream of %zu bytes decodes to %d bytes with liblz4", worst.name,
             worst.stream.size(), decoded);
    TB_CHECK(worst.stream.size() <= kStreamMax, "%s stream of %zu bytes does not fit in 7 sectors", worst.name,
             worst.stream.size());
    unsigned size_class = unsigned((worst.stream.size() + 511) / 512);
    worst.loaded = bench.preload_stream(worst.page, worst.stream, size_class);
    TB_CHECK(worst.loaded.crc == uint32_t(crc32(0, worst.stream.data(), unsigned(worst.stream.size()))),
             "preload stored a CRC that zlib does not give");
    bench.model.set_content(worst.page, page);
    tb_note("worst_streams: page %#llx, %s, %zu bytes in %u sectors, %u matches", (unsigned long long)worst.page,
            worst.name, worst.stream.size(), size_class, count_matches(worst.stream));
  }

  fixed_latency(bench.near, 60);
  fixed_latency(bench.far, 60);
  bench.start();
  bench.host.config.valid_percent = 100;
  bench.host.config.rready_percent = 100;

  // Each read finds its entry cold, so the fill is part of the figure
  uint64_t fills = 0;
  bench.near.on_ar = [&](uint8_t id, uint64_t, unsigned) { fills += (id >> 6) == 0; };
  uint64_t worst_cycles = 0;
  std::vector<std::pair<const WorstCase*, uint64_t>> figures;
  for (auto& worst : cases) {
    uint64_t fills_before = fills;
    auto read = line_read(1, worst.page, 63, 1);
    bench.host.push(read);
    bench.drain();
    uint64_t took = read->done_cycle - read->accept_cycle;
    figures.push_back({&worst, took});
    worst_cycles = std::max(worst_cycles, took);
    tb_note("worst_streams: page %#llx (%s): last line %llu cycles after AR, %s", (unsigned long long)worst.page,
            worst.name, (unsigned long long)took, read->poisoned_beats() ? "poisoned" : "data matches liblz4");
    TB_CHECK(fills > fills_before, "the read of page %#llx found its entry cached", (unsigned long long)worst.page);
    TB_CHECK(read->poisoned_beats() == 0, "legal stream on page %#llx came back poisoned", (unsigned long long)worst.page);
  }

  // The whole page once more from its new frame
  for (auto& worst : cases) bench.host.push(line_read(2, worst.page, 0, 64));
  bench.drain();
  auto counters = bench.read_counters();
  tb_note("worst_streams: worst %llu cycles from AR to the last line (bound %llu), PROMOTION %u, FMT %u, CRC %u, "
          "JOB_TIMEOUT %u",
          (unsigned long long)worst_cycles, (unsigned long long)bound, counters[MTC_CNT_PROMOTION],
          counters[MTC_CNT_FMT], counters[MTC_CNT_CRC], counters[MTC_CNT_JOB_TIMEOUT]);
  TB_CHECK(counters[MTC_CNT_FMT] + counters[MTC_CNT_CRC] + counters[MTC_CNT_JOB_TIMEOUT] == 0,
           "a legal stream was counted as an error");
  TB_CHECK(counters[MTC_CNT_PROMOTION] == cases.size(), "PROMOTION %u, expected %zu", counters[MTC_CNT_PROMOTION],
           cases.size());
  print_stats(bench, "worst_streams");
  bench.audit();
  for (auto& [worst, took] : figures)
    TB_CHECK(took <= bound, "page %#llx (%s): last line %llu cycles after AR, bound %llu",
             (unsigned long long)worst->page, worst->name, (unsigned long long)took, (unsigned long long)bound);
}
