// Compressor testbench: corpus pages through mtc_comp, checked with liblz4 and zlib
#include <lz4.h>
#include <zlib.h>

#include <algorithm>
#include <cstdio>
#include <cstring>
#include <deque>
#include <map>
#include <memory>
#include <string>
#include <vector>

#include "Vmtc_comp.h"
#include "corpus.h"
#include "lz4_ref.h"
#include "port_bits.h"
#include "verilated.h"
#if VM_COVERAGE
#include "verilated_cov.h"
#endif

namespace {

// Command line, for the +verilator+ options
int command_argc = 0;
char** command_argv = nullptr;

// Packed struct layouts, LSB of each field
namespace line_field {
constexpr unsigned data = 0, line = 512, valid = 518;
}
namespace result_field {
constexpr unsigned crc = 0, length = 32, incompressible = 44, zero = 45, valid = 46;
}
namespace beat_field {
constexpr unsigned last = 0, data = 1, beat = 257, valid = 264;
}

constexpr int kLines = 64;
constexpr int kLineBytes = 64;
constexpr int kBeatBytes = 32;
constexpr int kStreamMaxBytes = 3584;
constexpr double kRatioTarget = 1.25;
constexpr uint64_t kWatchdog = 20000;

// Rate bound of one page: 4,096 bytes at 8 a cycle, plus the fixed depth of the
// compressor from the first line to the result. The match finder may trail the scan by
// its lag limit, and the encoder queue may hold its backlog limit ahead of the last record.
constexpr int kScanCycles = 4096 / 8;
constexpr int kStartCycles = 2;        // line write, page start
constexpr int kScanDepthCycles = 4;    // issue to slot count
constexpr int kFinderLagCycles = 28;   // lag limit and overshoot
constexpr int kLastSeekCycles = 2;     // seek past the last match start, last record
constexpr int kBacklogCycles = 10;     // records ahead of the last, one cycle each
constexpr int kEncodeCycles = 5;       // queue, length, extension, emit, lane
constexpr int kPackCycles = 4;         // pack, last word, end, done
constexpr int kResultCycles = 1;       // result register
constexpr int kPipelineCycles = kStartCycles + kScanDepthCycles + kFinderLagCycles + kLastSeekCycles +
                                kBacklogCycles + kEncodeCycles + kPackCycles + kResultCycles;
constexpr int kPageCycleBound = kScanCycles + kPipelineCycles;

// The hash table is cleared for 256 cycles after reset, and the rate is measured after that
constexpr int kTableClearCycles = 256 + 8;

struct Policy {
  int line_gap = 0;
  int beat_stall = 0;
  int release_delay = 0;
  bool discard = false;       // release before reading every beat
  int flush_at_line = -1;     // flush once this many lines went in, 64 flushes a held result
  bool flush_mid_beats = false;
  bool solo = false;          // enters only when nothing else is in flight
};

struct PageJob {
  uint64_t serial = 0;
  const Page* page = nullptr;
  Policy policy;
  int lz4_length = 0;

  int lines_sent = 0;
  uint64_t first_line_cycle = 0;
  uint64_t last_line_cycle = 0;
  bool flushed = false;

  bool has_result = false;
  uint64_t result_cycle = 0;
  uint64_t result_word = 0;
  bool zero = false, incompressible = false;
  int length = 0;
  uint32_t crc = 0;
  std::vector<uint8_t> stream;
  int beats = 0;
  bool last_seen = false;
  bool released = false;
  uint64_t ready_to_release = 0;
  std::vector<std::string> errors;
};

struct ClassSize {
  uint64_t pages = 0, ours = 0, reference = 0, incompressible = 0, fit_but_flagged = 0;
};

class Bench {
 public:
  Bench(uint64_t seed) : rng_(seed) {
    context_ = std::make_unique<VerilatedContext>();
    if (command_argc) context_->commandArgs(command_argc, command_argv);
    context_->randReset(2);
    context_->randSeed(int(seed & 0x7fffffff));
    context_->fatalOnError(false);
    dut_ = std::make_unique<Vmtc_comp>(context_.get());
    clear_inputs();
    dut_->rst_ni = 1;
    half_cycle(0);
    reset(8);
  }

  ~Bench() {
    dut_->final();
#if VM_COVERAGE
    context_->coveragep()->write(context_->coverageFilename());
#endif
  }

  std::vector<PageJob>& finished() { return finished_; }
  std::vector<std::string>& failures() { return failures_; }
  uint64_t hangs() const { return hangs_; }
  uint64_t assertion_failures() const { return assertion_failures_; }

  void submit(const Page& page, const Policy& policy) {
    PageJob job;
    job.serial = next_serial_++;
    job.page = &page;
    job.policy = policy;
    std::vector<char> out(size_t(LZ4_compressBound(4096)));
    job.lz4_length = LZ4_compress_default(reinterpret_cast<const char*>(page.bytes.data()), out.data(), 4096,
                                          int(out.size()));
    queue_.push_back(job);
  }

  void drain() {
    while (!queue_.empty() || !inflight_.empty()) step();
  }

  void idle(int cycles) {
    for (int i = 0; i < cycles; ++i) step();
  }

  void reset_now(int cycles) {
    for (PageJob& job : inflight_) {
      job.flushed = true;
      finished_.push_back(job);
    }
    inflight_.clear();
    reset(cycles);
  }

  void reset(int cycles) {
    dut_->rst_ni = 0;
    clear_inputs();
    for (int i = 0; i < cycles; ++i) {
      half_cycle(0);
      if (dut_->line_ready_o || get_bits(dut_->result_o, result_field::valid, 1) ||
          get_bits(dut_->beat_o, beat_field::valid, 1)) {
        error_global("valid or ready output high during reset");
      }
      half_cycle(1);
      cycle_++;
    }
    dut_->rst_ni = 1;
    line_held_ = false;
    result_seen_ = false;
    last_progress_ = cycle_;
  }

 private:
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vmtc_comp> dut_;
  SplitMix64 rng_;
  uint64_t cycle_ = 0;
  uint64_t next_serial_ = 0;
  std::deque<PageJob> queue_;
  std::deque<PageJob> inflight_;
  std::vector<PageJob> finished_;
  std::vector<std::string> failures_;
  uint64_t hangs_ = 0;
  uint64_t assertion_failures_ = 0;
  int errors_seen_ = 0;
  uint64_t last_progress_ = 0;

  bool line_held_ = false;
  bool result_seen_ = false;
  bool release_now_ = false;
  bool flush_now_ = false;

  void half_cycle(int clock) {
    dut_->clk_i = uint8_t(clock);
    dut_->eval();
    context_->timeInc(1);
    if (context_->errorCount() != errors_seen_) {
      errors_seen_ = context_->errorCount();
      assertion_failures_++;
      error_global("assertion failed in the design");
    }
  }

  void error_global(const std::string& text) {
    failures_.push_back("cycle " + std::to_string(cycle_) + ": " + text);
  }

  void clear_inputs() {
    for (int i = 0; i < 17; ++i) dut_->line_i[i] = 0;
    dut_->flush_i = 0;
    dut_->release_i = 0;
    dut_->beat_ready_i = 1;
  }

  // Page whose lines are going in, and page whose result is due
  PageJob* feeding() {
    for (PageJob& job : inflight_) {
      if (job.lines_sent < kLines) return &job;
    }
    return nullptr;
  }

  PageJob* resulting() { return inflight_.empty() ? nullptr : &inflight_.front(); }

  void admit() {
    // Up to two pages in flight, so the next page goes in while a result is held
    while (!queue_.empty() && inflight_.size() < 2 && !feeding() &&
           !(queue_.front().policy.solo && !inflight_.empty())) {
      inflight_.push_back(queue_.front());
      queue_.pop_front();
    }
  }

  void drive() {
    dut_->release_i = release_now_;
    dut_->flush_i = flush_now_;
    release_now_ = false;
    bool flushing = flush_now_;
    flush_now_ = false;

    // Page lines with gaps, a held line staying as it is
    PageJob* in = feeding();
    if (flushing) line_held_ = false;
    if (!line_held_) {
      put_bits(dut_->line_i, line_field::valid, 1, 0);
      if (in && !flushing && !rng_.chance(uint32_t(in->policy.line_gap))) {
        put_bits(dut_->line_i, line_field::valid, 1, 1);
        put_bits(dut_->line_i, line_field::line, 6, uint64_t(in->lines_sent));
        put_bytes(dut_->line_i, line_field::data, in->page->bytes.data() + in->lines_sent * kLineBytes,
                  kLineBytes);
      }
    }
    PageJob* out = resulting();
    dut_->beat_ready_i = !(out && rng_.chance(uint32_t(out->policy.beat_stall)));
  }

  void step() {
    admit();
    drive();
    half_cycle(0);
    sample();
    half_cycle(1);
    cycle_++;
    plan();
    if (cycle_ > last_progress_ + kWatchdog && (!inflight_.empty() || !queue_.empty())) hang();
  }

  void sample() {
    bool flushing = dut_->flush_i;
    bool releasing = dut_->release_i;
    PageJob* in = feeding();

    // Line handshake
    bool line_valid = get_bits(dut_->line_i, line_field::valid, 1);
    if (line_valid && dut_->line_ready_o && in) {
      if (in->lines_sent == 0) in->first_line_cycle = cycle_;
      in->last_line_cycle = cycle_;
      in->lines_sent++;
      last_progress_ = cycle_;
      line_held_ = false;
    } else {
      line_held_ = line_valid;
    }

    // Result, new or held
    PageJob* out = resulting();
    bool result_valid = get_bits(dut_->result_o, result_field::valid, 1);
    bool beat_valid = get_bits(dut_->beat_o, beat_field::valid, 1);
    if (result_valid) {
      if (!out || out->lines_sent < kLines) {
        error_global("result_o valid before the page was complete");
      } else if (!out->has_result) {
        take_result(*out);
      } else if (dut_->result_o != out->result_word) {
        out->errors.push_back("result_o changed while held");
      }
    } else if (out && out->has_result && !out->released) {
      out->errors.push_back("result_o dropped before release");
    }

    // Beats
    if (beat_valid) {
      bool legal = out && out->has_result && !out->zero && !out->incompressible && result_valid;
      if (!legal) {
        error_global("beat_o valid without a compressible result");
      } else if (dut_->beat_ready_i) {
        take_beat(*out);
      }
    }

    if (releasing && out && out->has_result) {
      out->released = true;
      complete(*out);
    }
    if (flushing) {
      for (PageJob& job : inflight_) {
        job.flushed = true;
        finished_.push_back(job);
      }
      inflight_.clear();
      line_held_ = false;
      last_progress_ = cycle_;
    }
  }

  void take_result(PageJob& job) {
    job.has_result = true;
    job.result_cycle = cycle_;
    job.result_word = dut_->result_o;
    job.zero = get_bits(dut_->result_o, result_field::zero, 1);
    job.incompressible = get_bits(dut_->result_o, result_field::incompressible, 1);
    job.length = int(get_bits(dut_->result_o, result_field::length, 12));
    job.crc = uint32_t(get_bits(dut_->result_o, result_field::crc, 32));
    job.ready_to_release = cycle_ + uint64_t(job.policy.release_delay);
    last_progress_ = cycle_;
  }

  void take_beat(PageJob& job) {
    int index = int(get_bits(dut_->beat_o, beat_field::beat, 7));
    bool last = get_bits(dut_->beat_o, beat_field::last, 1);
    int due = (job.length + kBeatBytes - 1) / kBeatBytes;
    if (index != job.beats) {
      job.errors.push_back("beat " + std::to_string(index) + " where " + std::to_string(job.beats) + " was due");
    }
    if (job.last_seen) job.errors.push_back("beat after the last one");
    if (last != (job.beats == due - 1)) {
      job.errors.push_back("last flag on beat " + std::to_string(job.beats) + " of " + std::to_string(due));
    }
    uint8_t data[kBeatBytes];
    get_bytes(dut_->beat_o, beat_field::data, data, kBeatBytes);
    job.stream.insert(job.stream.end(), data, data + kBeatBytes);
    job.beats++;
    job.last_seen = job.last_seen || last;
    last_progress_ = cycle_;
  }

  // Release once the beats are in, or early for a discard
  void plan() {
    PageJob* out = resulting();
    if (out && out->has_result && !out->released && cycle_ >= out->ready_to_release) {
      bool compressible = !out->zero && !out->incompressible;
      bool all_beats = out->last_seen || (compressible && out->beats * kBeatBytes >= out->length && out->beats > 0);
      if (!compressible || all_beats || (out->policy.discard && out->beats >= 1)) release_now_ = true;
    }

    // Flush at a chosen point of a page
    PageJob* in = feeding();
    for (PageJob& job : inflight_) {
      if (job.policy.flush_at_line < 0) continue;
      bool mid_page = &job == in && job.lines_sent == job.policy.flush_at_line && job.lines_sent < kLines &&
                      !line_held_;
      bool held = job.policy.flush_at_line >= kLines && job.has_result &&
                  (!job.policy.flush_mid_beats || job.beats >= 2 || job.zero || job.incompressible);
      if (mid_page || held) {
        flush_now_ = true;
        release_now_ = false;
        job.policy.flush_at_line = -1;
      }
    }
  }

  void complete(PageJob& job) {
    finished_.push_back(job);
    inflight_.pop_front();
  }

  void hang() {
    hangs_++;
    std::string where = inflight_.empty() ? std::string("queue") : inflight_.front().page->source;
    error_global("hang: nothing moved for " + std::to_string(kWatchdog) + " cycles at page " + where);
    for (PageJob& job : inflight_) {
      job.errors.push_back("hang");
      finished_.push_back(job);
    }
    inflight_.clear();
    reset(8);
  }
};

// ---------------------------------------------------------------------------
// Checks of one finished page
// ---------------------------------------------------------------------------

bool all_zero(const Page& page) {
  return std::all_of(page.bytes.begin(), page.bytes.end(), [](uint8_t b) { return b == 0; });
}

void check_page(PageJob& job) {
  if (job.flushed || !job.has_result) return;
  const Page& page = *job.page;
  bool zero_page = all_zero(page);
  if (job.zero != zero_page) {
    job.errors.push_back(zero_page ? "zero page not flagged zero" : "nonzero page flagged zero");
    return;
  }
  if (job.zero) return;
  if (job.incompressible) {
    if (job.beats) job.errors.push_back("beats on an incompressible result");
    return;
  }
  if (page.kind == PageClass::Random) job.errors.push_back("random page flagged compressible");
  if (job.length < 1 || job.length > kStreamMaxBytes) {
    job.errors.push_back("compressible result of length " + std::to_string(job.length));
    return;
  }
  int due = (job.length + kBeatBytes - 1) / kBeatBytes;
  if (job.policy.discard && job.beats < due) return;
  if (job.beats != due) {
    job.errors.push_back(std::to_string(job.beats) + " beats for length " + std::to_string(job.length));
    return;
  }

  // Stream bytes past the length are zero
  for (size_t i = size_t(job.length); i < job.stream.size(); ++i) {
    if (job.stream[i]) {
      job.errors.push_back("nonzero byte past the length in the last beat");
      break;
    }
  }

  uint32_t crc = uint32_t(crc32(0L, job.stream.data(), uInt(job.length)));
  if (crc != job.crc) job.errors.push_back("result crc differs from zlib crc32 of the stream");

  std::vector<char> out(4096);
  int size = LZ4_decompress_safe(reinterpret_cast<const char*>(job.stream.data()), out.data(), job.length, 4096);
  if (size != 4096) {
    job.errors.push_back("LZ4_decompress_safe returns " + std::to_string(size));
  } else if (std::memcmp(out.data(), page.bytes.data(), 4096)) {
    job.errors.push_back("LZ4_decompress_safe output differs from the page");
  }

  // The decompressor's own rules are stricter than liblz4 (no zero offset)
  RefDecode ref = ref_decode(job.stream.data(), job.length);
  if (ref.code != ErrNone) job.errors.push_back(std::string("stream breaks the decoder rules: ") + err_name(ref.code));
}

const char* size_class(PageClass kind) {
  switch (kind) {
    case PageClass::Elf: return "elf";
    case PageClass::Python: return "python";
    default: return "other";
  }
}

uint64_t median(std::vector<uint64_t> values) {
  if (values.empty()) return 0;
  std::sort(values.begin(), values.end());
  return values[values.size() / 2];
}

int summarize(Bench& bench, const char* title, bool ratio_target, bool list_pages = false) {
  uint64_t pages = 0, failed = 0, flushed = 0;
  std::map<std::string, ClassSize> sizes;
  std::vector<uint64_t> cycles, intake;
  size_t printed = 0;
  for (PageJob& job : bench.finished()) {
    if (job.flushed) {
      flushed++;
      continue;
    }
    check_page(job);
    pages++;
    if (!job.errors.empty()) {
      failed++;
      if (printed++ < 40) {
        std::printf("  FAIL page %llu %s: %s\n", (unsigned long long)job.serial, job.page->source.c_str(),
                    job.errors.front().c_str());
      }
      continue;
    }
    if (list_pages && job.has_result) {
      std::printf("  %-50s %s, LZ4_compress_default %d\n", job.page->source.c_str(),
                  job.zero ? "zero" : job.incompressible ? "incompressible" : ("length " + std::to_string(job.length)).c_str(),
                  job.lz4_length);
    }
    if (job.has_result && job.first_line_cycle) {
      cycles.push_back(job.result_cycle - job.first_line_cycle + 1);
      intake.push_back(job.last_line_cycle - job.first_line_cycle + 1);
    }
    if (job.zero) continue;

    // Incompressible pages stay near at 4,096 bytes, on both sides
    int reference = job.lz4_length <= kStreamMaxBytes ? job.lz4_length : 4096;
    int ours = job.incompressible ? 4096 : job.length;
    for (const std::string& name : {std::string(size_class(job.page->kind)), std::string("overall")}) {
      ClassSize& size = sizes[name];
      size.pages++;
      size.ours += uint64_t(ours);
      size.reference += uint64_t(reference);
      size.incompressible += job.incompressible;
      size.fit_but_flagged += job.incompressible && job.lz4_length <= kStreamMaxBytes;
    }
  }
  for (const std::string& failure : bench.failures()) std::printf("  FAIL %s\n", failure.c_str());

  bool ratio_ok = true;
  if (ratio_target) {
    for (const char* name : {"elf", "python", "other", "overall"}) {
      const ClassSize& size = sizes[name];
      double ratio = size.reference ? double(size.ours) / double(size.reference) : 0.0;
      std::printf("compressed size %-7s: %llu pages, %llu bytes against %llu for LZ4_compress_default, ratio %.3f, "
                  "%llu incompressible (%llu of them fit with LZ4_compress_default)\n",
                  name, (unsigned long long)size.pages, (unsigned long long)size.ours,
                  (unsigned long long)size.reference, ratio, (unsigned long long)size.incompressible,
                  (unsigned long long)size.fit_but_flagged);
    }
    const ClassSize& overall = sizes["overall"];
    ratio_ok = overall.reference && double(overall.ours) <= kRatioTarget * double(overall.reference);
    std::printf("compressed size: overall ratio %.3f, target at most %.2f: %s\n",
                overall.reference ? double(overall.ours) / double(overall.reference) : 0.0, kRatioTarget,
                ratio_ok ? "met" : "MISSED");
  }
  if (!cycles.empty()) {
    std::printf("cycles per page, first line to result: min %llu, median %llu, max %llu\n",
                (unsigned long long)*std::min_element(cycles.begin(), cycles.end()),
                (unsigned long long)median(cycles),
                (unsigned long long)*std::max_element(cycles.begin(), cycles.end()));
    std::printf("cycles per page, first line to last line accepted: min %llu, median %llu, max %llu\n",
                (unsigned long long)*std::min_element(intake.begin(), intake.end()),
                (unsigned long long)median(intake),
                (unsigned long long)*std::max_element(intake.begin(), intake.end()));
  }
  std::printf("%s: %llu pages, %llu failed, %llu flushed, %llu hangs, %llu assertion failures\n", title,
              (unsigned long long)pages, (unsigned long long)failed, (unsigned long long)flushed,
              (unsigned long long)bench.hangs(), (unsigned long long)bench.assertion_failures());
  bool ok = pages && !failed && bench.failures().empty() && ratio_ok;
  return ok ? 0 : 1;
}

Policy random_policy(SplitMix64& rng) {
  Policy policy;
  policy.line_gap = rng.chance(40) ? 0 : int(rng.below(60));
  policy.beat_stall = rng.chance(40) ? 0 : int(rng.below(60));
  policy.release_delay = rng.chance(50) ? 0 : int(rng.below(20));
  policy.discard = rng.chance(8);
  return policy;
}

int run_corpus(uint64_t seed, const std::vector<Page>& pages) {
  Bench bench(seed);
  SplitMix64 rng(seed);
  for (const Page& page : pages) bench.submit(page, random_policy(rng));
  bench.drain();
  return summarize(bench, "comp corpus", false);
}

// Worst cycles per page against the rate bound. A page alone counts from its first
// line to its result, and back to back from the previous result to its own.
struct PageCycles {
  uint64_t worst = 0, median = 0, pages = 0;
  std::string worst_page;
  std::vector<std::string> over;
};

PageCycles page_cycles(Bench& bench, bool back_to_back) {
  PageCycles figure;
  std::vector<uint64_t> cycles;
  uint64_t previous = 0;
  for (const PageJob& job : bench.finished()) {
    if (job.flushed || !job.has_result || !job.errors.empty()) continue;
    bool follows = back_to_back && previous;
    uint64_t spent = follows ? job.result_cycle - previous : job.result_cycle - job.first_line_cycle + 1;
    previous = job.result_cycle;
    cycles.push_back(spent);
    if (spent > uint64_t(kPageCycleBound)) figure.over.push_back(job.page->source + ": " + std::to_string(spent));
    if (spent > figure.worst) {
      figure.worst = spent;
      figure.worst_page = job.page->source;
    }
  }
  figure.pages = cycles.size();
  figure.median = median(cycles);
  return figure;
}

bool report_cycles(const char* title, const PageCycles& figure) {
  bool ok = figure.pages && figure.worst <= uint64_t(kPageCycleBound);
  for (size_t i = 0; i < figure.over.size() && i < 20; ++i) {
    std::printf("  page over the bound, %s cycles\n", figure.over[i].c_str());
  }
  std::printf("cycles per page %s: median %llu, worst %llu (%s), bound %d: %s\n", title,
              (unsigned long long)figure.median, (unsigned long long)figure.worst, figure.worst_page.c_str(),
              kPageCycleBound, ok ? "met" : "MISSED");
  return ok;
}

int run_ratio(uint64_t seed, const std::vector<Page>& pages) {
  Bench alone(seed);
  alone.idle(kTableClearCycles);
  Policy solo;
  solo.solo = true;
  for (const Page& page : pages) alone.submit(page, solo);
  alone.drain();
  int status = summarize(alone, "comp ratio, pages alone", true);

  Bench stream(seed);
  stream.idle(kTableClearCycles);
  for (const Page& page : pages) stream.submit(page, Policy{});
  stream.drain();
  status |= summarize(stream, "comp ratio, back to back", true);

  bool alone_ok = report_cycles("alone, first line to result", page_cycles(alone, false));
  bool stream_ok = report_cycles("back to back, result to result", page_cycles(stream, true));
  return (status || !alone_ok || !stream_ok) ? 1 : 0;
}

// Pages made for the corners: sizes around 3,584, matches up to the last byte,
// a single nonzero byte, and repeats at every short period
std::vector<Page> synthetic_pages(uint64_t seed) {
  std::vector<Page> pages;
  SplitMix64 rng(seed);
  auto blank = [&](const std::string& name) {
    Page page;
    page.kind = PageClass::Repeat;
    page.bytes.fill(0);
    page.source = name;
    return page;
  };

  for (int random_bytes = 3500; random_bytes <= 3620; random_bytes += random_bytes >= 3544 && random_bytes < 3556 ? 1 : 4) {
    Page page = blank("random head of " + std::to_string(random_bytes) + " bytes");
    for (int i = 0; i < random_bytes; ++i) page.bytes[size_t(i)] = uint8_t(rng.next());
    for (int i = random_bytes; i < 4096; ++i) page.bytes[size_t(i)] = uint8_t(i % 7 + 1);
    pages.push_back(page);
  }
  for (int head : {1, 5, 12, 13, 100, 4000, 4083, 4084, 4090}) {
    Page page = blank("random head of " + std::to_string(head) + " bytes, zeros after");
    for (int i = 0; i < head; ++i) page.bytes[size_t(i)] = uint8_t(rng.next() | 1);
    pages.push_back(page);
  }
  for (int tail : {1, 4, 5, 6, 11, 12, 13, 64}) {
    Page page = blank("zeros, random tail of " + std::to_string(tail) + " bytes");
    for (int i = 4096 - tail; i < 4096; ++i) page.bytes[size_t(i)] = uint8_t(rng.next() | 1);
    pages.push_back(page);
  }
  // A compressible head, then random bytes to the end that still fit in 3,584 bytes,
  // so the rest of the page is one long literal run that the finder closes early
  for (int start : {600, 900, 1200, 1800, 2400, 3000}) {
    Page page = blank("zeros, random from byte " + std::to_string(start));
    for (int i = start; i < 4096; ++i) page.bytes[size_t(i)] = uint8_t(rng.next());
    pages.push_back(page);
  }
  for (int at : {0, 1, 63, 64, 2048, 4031, 4095}) {
    Page page = blank("single nonzero byte at " + std::to_string(at));
    page.bytes[size_t(at)] = 0x80;
    pages.push_back(page);
  }
  for (int period = 1; period <= 20; ++period) {
    Page page = blank("period " + std::to_string(period) + " after a random line");
    std::vector<uint8_t> unit(static_cast<size_t>(period));
    for (auto& b : unit) b = uint8_t(rng.next());
    for (int i = 0; i < 4096; ++i) page.bytes[size_t(i)] = i < 64 ? uint8_t(rng.next()) : unit[size_t(i % period)];
    pages.push_back(page);
  }

  // Four-byte keys that recur at many distances, to crowd the hash banks
  for (int variant = 0; variant < 4; ++variant) {
    Page page = blank("recurring keys " + std::to_string(variant));
    std::vector<uint32_t> keys(static_cast<size_t>(8 + variant * 24));
    for (auto& key : keys) key = uint32_t(rng.next());
    for (int i = 0; i < 4096; i += 4) {
      uint32_t key = keys[rng.below(uint32_t(keys.size()))];
      if (rng.chance(10)) key ^= uint32_t(rng.next());
      std::memcpy(page.bytes.data() + i, &key, 4);
    }
    pages.push_back(page);
  }
  return pages;
}

int run_synthetic(uint64_t seed) {
  std::vector<Page> pages = synthetic_pages(seed);
  Bench bench(seed);
  SplitMix64 rng(seed + 1);
  for (int round = 0; round < 2; ++round) {
    for (const Page& page : pages) bench.submit(page, round ? random_policy(rng) : Policy{});
  }
  bench.drain();
  return summarize(bench, "comp synthetic", false, true);
}

// The rate bound on the corner pages, each alone
int run_synthetic_rate(uint64_t seed) {
  std::vector<Page> pages = synthetic_pages(seed);
  Bench bench(seed);
  bench.idle(kTableClearCycles);
  Policy solo;
  solo.solo = true;
  for (const Page& page : pages) bench.submit(page, solo);
  bench.drain();
  int status = summarize(bench, "comp synthetic rate", false);
  bool ok = report_cycles("alone, first line to result", page_cycles(bench, false));
  return (status || !ok) ? 1 : 0;
}

// Pages spliced from corpus lines, with repeated, zero and shifted lines
int run_mixed(uint64_t seed, const std::vector<Page>& pages, int count) {
  std::vector<Page> mixed(static_cast<size_t>(count));
  SplitMix64 rng(seed);
  for (int n = 0; n < count; ++n) {
    Page& page = mixed[size_t(n)];
    page.kind = PageClass::Repeat;
    page.source = "mixed " + std::to_string(n);
    for (int line = 0; line < kLines; ++line) {
      uint8_t* to = page.bytes.data() + line * kLineBytes;
      const Page& from = pages[rng.below(uint32_t(pages.size()))];
      int shift = int(rng.below(4096 - kLineBytes));
      switch (rng.below(8)) {
        case 0: std::memset(to, 0, kLineBytes); break;
        case 1:
          if (line > 0) {
            std::memcpy(to, page.bytes.data() + rng.below(uint32_t(line)) * kLineBytes, kLineBytes);
            break;
          }
          [[fallthrough]];
        default: std::memcpy(to, from.bytes.data() + shift, kLineBytes); break;
      }
    }
  }
  Bench bench(seed);
  for (const Page& page : mixed) bench.submit(page, random_policy(rng));
  bench.drain();
  return summarize(bench, "comp mixed", false);
}

// Flush at points through a page and through a held result, reset under traffic
int run_flush(uint64_t seed, const std::vector<Page>& pages) {
  Bench bench(seed);
  SplitMix64 rng(seed);
  std::vector<const Page*> picks;
  for (const Page& page : pages) {
    if (page.kind == PageClass::Elf || page.kind == PageClass::Python) picks.push_back(&page);
    if (picks.size() == 40) break;
  }
  const Page* zero = nullptr;
  const Page* random = nullptr;
  for (const Page& page : pages) {
    if (page.kind == PageClass::Zero && !zero) zero = &page;
    if (page.kind == PageClass::Random && !random) random = &page;
  }

  int case_number = 0;
  for (int at : {0, 1, 17, 63, 64, 65}) {
    for (const Page* victim : {picks[size_t(case_number) % picks.size()], zero, random}) {
      Policy policy = random_policy(rng);
      policy.discard = false;
      policy.flush_at_line = std::min(at, 64);
      policy.flush_mid_beats = at == 65;
      bench.submit(*victim, policy);
      bench.submit(*picks[size_t(case_number + 1) % picks.size()], random_policy(rng));
      bench.submit(*picks[size_t(case_number + 2) % picks.size()], Policy{});
      case_number++;
    }
  }
  bench.drain();

  // Reset in the middle of pages, then a page in the first cycle after it
  for (int at : {5, 100, 700}) {
    bench.submit(*picks[size_t(at) % picks.size()], random_policy(rng));
    bench.submit(*picks[size_t(at + 1) % picks.size()], random_policy(rng));
    bench.idle(at);
    bench.reset_now(4);
    bench.submit(*picks[size_t(at + 2) % picks.size()], Policy{});
    bench.drain();
  }
  return summarize(bench, "comp flush and reset", false);
}

}  // namespace

int main(int argc, char** argv) {
  command_argc = argc;
  command_argv = argv;
  std::string mode = "corpus";
  uint64_t seed = 1;
  int count = 1500;
  bool list_files = true;
  for (int i = 1; i < argc; ++i) {
    std::string arg = argv[i];
    if (arg == "--mode" && i + 1 < argc) mode = argv[++i];
    else if (arg == "--seed" && i + 1 < argc) seed = std::stoull(argv[++i]);
    else if (arg == "--count" && i + 1 < argc) count = std::stoi(argv[++i]);
    else if (arg == "--no-files") list_files = false;
  }

  if (mode == "synthetic") return run_synthetic(seed);
  if (mode == "synthetic_rate") return run_synthetic_rate(seed);

  std::vector<Page> pages;
  try {
    pages = build_corpus(CorpusOptions{});
  } catch (const std::exception& error) {
    std::printf("FAIL %s\n", error.what());
    return 2;
  }
  print_corpus_summary(stdout, pages, list_files);

  if (mode == "corpus") return run_corpus(seed, pages);
  if (mode == "ratio") return run_ratio(seed, pages);
  if (mode == "flush") return run_flush(seed, pages);
  if (mode == "mixed") return run_mixed(seed, pages, count);
  std::printf("unknown mode %s\n", mode.c_str());
  return 2;
}
