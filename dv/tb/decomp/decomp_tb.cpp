// Decompressor testbench: directed, corpus, latency, worst-case and fuzz runs on mtc_decomp
#include <lz4.h>
#include <sys/wait.h>
#include <unistd.h>

#include <algorithm>
#include <array>
#include <cstdio>
#include <cstring>
#include <deque>
#include <map>
#include <memory>
#include <set>
#include <string>
#include <vector>

#include "Vmtc_decomp.h"
#include "corpus.h"
#include "lz4_ref.h"
#include "port_bits.h"
#include "stream_gen.h"
#include "verilated.h"
#if VM_COVERAGE
#include "verilated_cov.h"
#endif

namespace {

// Command line for the +verilator+ options, and the name part of a fuzz shard's coverage file
int command_argc = 0;
char** command_argv = nullptr;
std::string coverage_part;

// Packed struct layouts, LSB of each field
namespace setup_field {
constexpr unsigned crc = 0, length = 32, buffer = 44, valid = 45;
}
namespace beat_field {
constexpr unsigned error = 0, data = 1, beat = 257, buffer = 264, valid = 265;
}
namespace start_field {
constexpr unsigned fwd_last = 0, fwd_first = 6, fwd_tag = 12, forward = 18, job = 19, buffer = 21,
                   valid = 22;
}
namespace line_field {
constexpr unsigned data = 0, line = 512, valid = 518;
}
namespace fwd_field {
constexpr unsigned poison = 0, data = 1, line = 513, tag = 519, valid = 525;
}
namespace done_field {
constexpr unsigned code = 0, job = 5, valid = 7;
}

constexpr int kLines = 64;
constexpr int kLineBytes = 64;
constexpr int kBeatBytes = 32;
constexpr uint64_t kBound = 1200;

// A worst legal stream must end within 1,200 cycles of the host AR. With a
// metadata miss at 60 cycles of near and far latency the top level spends
// 135 cycles from AR to the first far beat (top_perf_far_latency), and after
// done it waits for the B of the last frame write (60 cycles) before it
// commits and unlocks. We allow 210 for both, so the decoder keeps 990.
constexpr uint64_t kTopOutsideDecoder = 210;
constexpr uint64_t kWorstStreamBound = kBound - kTopOutsideDecoder;

// Slack after a CRC mismatch becomes known or an abort is pulsed, for lines
// already in the output stage. The contract gives no figure, so we allow a
// few cycles and report anything later.
constexpr uint64_t kStopSlack = 8;

struct Policy {
  int beat_gap = 0;
  int line_stall = 0;
  int fwd_stall = 0;
  bool late_start = false;
  bool solo = false;
  bool extra_beat = false;
  int abort_after = -1;
  int junk_beats = -1;  // an earlier setup of the buffer with this many beats, then the real one
};

struct Job {
  uint64_t serial = 0;
  std::string name;
  StreamCase input;
  Policy policy;
  int length = 0;
  int buffer = 0;
  int job_id = 0;
  bool forward = false;
  int tag = 0, first = 0, last = 0;
  std::set<uint32_t> allowed;  // done codes allowed, empty for any error
  std::vector<uint8_t> beyond;  // beat bytes after the stored length

  // Expectations
  RefDecode ref;
  bool format_past_slverr = false;
  bool crc_ok = true;
  bool lz4_accept = false;
  bool expect_accept = false;
  int good_lines = 0;

  // Progress
  bool setup_sent = false;
  uint64_t setup_cycle = 0;
  int junk_state = 0;
  int junk_sent = 0;
  int beats_total = 0;
  int beats_sent = 0;
  bool extra_sent = false;
  uint64_t first_beat_cycle = 0, last_beat_cycle = 0;
  bool start_driven = false, start_accepted = false;
  uint64_t start_cycle = 0;
  uint64_t current_since = 0;
  bool aborted = false;
  uint64_t abort_cycle = 0;
  int lines = 0;
  uint64_t last_line_cycle = 0, last_fwd_cycle = 0;
  std::array<int, kLines> fwd_count{};
  int fwd_clean = 0, fwd_poisoned = 0;
  uint64_t stalls = 0;
  bool done = false;
  uint32_t done_code = 0;
  uint64_t done_cycle = 0;
  std::vector<std::string> errors;

  uint64_t bound_start() const {
    return std::max({start_cycle, last_beat_cycle, current_since});
  }
};

struct Totals {
  uint64_t jobs = 0, passed = 0, failed = 0, hangs = 0;
  uint64_t agree = 0, disagree = 0;
  uint64_t format_streams = 0, format_agree = 0, zero_offset_disagree = 0;
  uint64_t crc_bad = 0, crc_bad_rejected = 0, slverr = 0, slverr_rejected = 0;
  uint64_t expected_accepts = 0, accepts = 0;
  uint64_t class_match = 0, class_checked = 0;
  uint64_t lines_after_fault = 0, bad_data = 0, over_bound = 0, poison_leak = 0;
  uint64_t max_cycles = 0;
  uint64_t assertion_failures = 0;
  uint64_t class_pairs[32][32] = {};  // reference code, design code

  void add(const Totals& other) {
    const uint64_t* from = reinterpret_cast<const uint64_t*>(&other);
    uint64_t* to = reinterpret_cast<uint64_t*>(this);
    size_t count = sizeof(Totals) / sizeof(uint64_t);
    for (size_t i = 0; i < count; ++i) {
      if (&to[i] == &max_cycles) {
        to[i] = std::max(to[i], from[i]);
      } else {
        to[i] += from[i];
      }
    }
  }
};

std::string format_line_index(int line) { return "line " + std::to_string(line); }

class Bench {
 public:
  Bench(uint64_t seed, bool verbose) : rng_(seed), verbose_(verbose) {
    context_ = std::make_unique<VerilatedContext>();
    if (command_argc) context_->commandArgs(command_argc, command_argv);
    context_->randReset(2);
    context_->randSeed(int(seed & 0x7fffffff));
    context_->fatalOnError(false);
    dut_ = std::make_unique<Vmtc_decomp>(context_.get());

    // Start with reset high so that its fall is an edge the flops see
    clear_inputs();
    dut_->rst_ni = 1;
    half_cycle(0);
    reset(8);
  }

  ~Bench() {
    dut_->final();
#if VM_COVERAGE
    std::string file = context_->coverageFilename();
    if (!coverage_part.empty()) {
      size_t dot = file.rfind(".dat");
      file = dot == std::string::npos ? file + coverage_part : file.substr(0, dot) + coverage_part + ".dat";
    }
    context_->coveragep()->write(file);
#endif
  }

  uint64_t now() const { return cycle_; }
  Totals& totals() { return totals_; }
  std::vector<std::string>& failures() { return failures_; }
  std::vector<Job>& finished() { return finished_; }

  // Expectations from the reference decoder and liblz4
  void prepare(Job& job) {
    const std::vector<uint8_t>& stream = job.input.stream;
    job.length = int(stream.size());
    job.beats_total = (job.length + kBeatBytes - 1) / kBeatBytes;
    int unreadable = job.input.slverr_beat >= 0 ? job.input.slverr_beat * kBeatBytes : 1 << 30;
    job.ref = ref_decode(stream.data(), job.length, unreadable);
    job.crc_ok = stream_crc(stream) == job.input.crc;

    // A job reports the first fault it detects, and a length field that
    // passes the stored length can be seen before the SLVERR beat arrives
    if (job.input.slverr_beat >= 0) {
      job.format_past_slverr = is_format_error(ref_decode(stream.data(), job.length, 1 << 30).code);
    }

    std::vector<char> out(kPageBytes);
    int size = LZ4_decompress_safe(reinterpret_cast<const char*>(stream.data()), out.data(),
                                   job.length, kPageBytes);
    job.lz4_accept = size == kPageBytes;

    bool ref_ok = job.ref.code == ErrNone;
    job.expect_accept = ref_ok && job.crc_ok && job.input.slverr_beat < 0;
    job.good_lines = ref_ok ? kLines : job.ref.produced / kLineBytes;
  }

  void submit(Job job) {
    job.serial = next_serial_++;
    prepare(job);
    queue_.push_back(std::move(job));
  }

  // Runs until every submitted job has finished
  void drain() {
    while (!queue_.empty() || !active_.empty()) step();
  }

  void idle(int cycles) {
    for (int i = 0; i < cycles; ++i) step();
  }

  // Abort with no job in the decoder must change nothing
  void abort_while_idle() {
    abort_idle_ = true;
    step();
  }

  // Reset in the middle of traffic. Jobs in flight are dropped unchecked
  void reset_now(int cycles) {
    active_.clear();
    reset(cycles);
  }

  void reset(int cycles) {
    dut_->rst_ni = 0;
    clear_inputs();
    for (int i = 0; i < cycles; ++i) {
      half_cycle(0);
      if (dut_->start_ready_o || get_bits(dut_->line_o, line_field::valid, 1) ||
          get_bits(dut_->fwd_o, fwd_field::valid, 1) || get_bits(dut_->done_o, done_field::valid, 1)) {
        global_error("valid or ready output high during reset");
      }
      half_cycle(1);
    }
    dut_->rst_ni = 1;
    line_held_ = fwd_held_ = false;
  }

 private:
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vmtc_decomp> dut_;
  SplitMix64 rng_;
  bool verbose_;
  uint64_t cycle_ = 0;
  uint64_t next_serial_ = 0;
  std::deque<Job> queue_;
  std::deque<Job> active_;
  std::vector<Job> finished_;
  std::vector<std::string> failures_;
  Totals totals_;
  uint64_t last_done_cycle_ = 0;
  int errors_seen_ = 0;
  bool abort_idle_ = false;

  // Held output payloads, for the stability check
  bool line_held_ = false, fwd_held_ = false;
  VlWide<17> line_copy_{}, fwd_copy_{};
  uint64_t line_valid_since_ = 0, fwd_valid_since_ = 0;

  void half_cycle(int clock) {
    dut_->clk_i = uint8_t(clock);
    dut_->eval();
    context_->timeInc(1);
    if (context_->errorCount() != errors_seen_) {
      errors_seen_ = context_->errorCount();
      totals_.assertion_failures++;
      global_error("assertion failed in the design");
    }
  }

  void global_error(const std::string& text) {
    Job* job = current();
    std::string where = job ? "job " + std::to_string(job->serial) + " (" + job->name + ")" : "no job";
    if (job) job->errors.push_back(text);
    if (!job) failures_.push_back("cycle " + std::to_string(cycle_) + " " + where + ": " + text);
  }

  void clear_inputs() {
    dut_->setup_i = 0;
    for (int i = 0; i < 9; ++i) dut_->beat_i[i] = 0;
    dut_->start_i = 0;
    dut_->withdraw_i = 0;
    dut_->abort_i = 0;
    dut_->line_ready_i = 1;
    dut_->fwd_ready_i = 1;
  }

  // Oldest started job without done: the one the outputs belong to
  Job* current() {
    for (Job& job : active_) {
      if (job.start_accepted && !job.done) return &job;
    }
    return nullptr;
  }

  void admit() {
    if (queue_.empty() || active_.size() >= 2) return;
    Job& next = queue_.front();
    if (next.policy.solo && !active_.empty()) return;
    if (!active_.empty() && active_.back().policy.solo) return;
    next.buffer = active_.empty() ? int(rng_.below(2)) : 1 - active_.front().buffer;
    int busy_id = active_.empty() ? -1 : active_.front().job_id;
    do {
      next.job_id = int(rng_.below(4));
    } while (next.job_id == busy_id);
    active_.push_back(std::move(next));
    queue_.pop_front();
  }

  void drive() {
    dut_->setup_i = 0;
    put_bits(dut_->beat_i, beat_field::valid, 1, 0);
    dut_->abort_i = 0;

    // Setup
    for (Job& job : active_) {
      if (job.setup_sent || job.junk_state == 1) continue;
      put_bits(dut_->setup_i, setup_field::valid, 1, 1);
      if (job.policy.junk_beats >= 0 && job.junk_state == 0) {
        put_bits(dut_->setup_i, setup_field::buffer, 1, uint64_t(job.buffer));
        put_bits(dut_->setup_i, setup_field::length, 12, 1 + rng_.below(3584));
        put_bits(dut_->setup_i, setup_field::crc, 32, rng_.next());
        job.junk_state = 1;
        job.setup_cycle = cycle_;
        break;
      }
      put_bits(dut_->setup_i, setup_field::buffer, 1, uint64_t(job.buffer));
      put_bits(dut_->setup_i, setup_field::length, 12, uint64_t(job.length));
      put_bits(dut_->setup_i, setup_field::crc, 32, job.input.crc);
      job.setup_sent = true;
      job.setup_cycle = cycle_;
      break;
    }

    // One far beat, from either buffer
    std::vector<Job*> streaming;
    for (Job& job : active_) {
      if (job.junk_state == 1) {
        if (job.setup_cycle < cycle_) streaming.push_back(&job);
        continue;
      }
      bool pending = job.beats_sent < job.beats_total ||
                     (job.policy.extra_beat && !job.extra_sent && !job.done);
      if (job.setup_sent && job.setup_cycle < cycle_ && pending) streaming.push_back(&job);
    }
    if (!streaming.empty()) {
      Job& job = *streaming[rng_.below(uint32_t(streaming.size()))];
      if (!rng_.chance(uint32_t(job.policy.beat_gap))) send_beat(job);
    }

    // Decode start, held until accepted
    for (size_t i = 0; i < active_.size(); ++i) {
      Job& job = active_[i];
      if (job.start_accepted) continue;
      if (i > 0 && !active_[i - 1].start_accepted) break;
      bool ready = job.setup_sent && job.setup_cycle < cycle_ &&
                   (!job.policy.late_start || job.beats_sent == job.beats_total);
      if (!job.start_driven && !ready) break;
      job.start_driven = true;
      uint32_t value = 0;
      put_bits(value, start_field::valid, 1, 1);
      put_bits(value, start_field::buffer, 1, uint64_t(job.buffer));
      put_bits(value, start_field::job, 2, uint64_t(job.job_id));
      put_bits(value, start_field::forward, 1, job.forward);
      put_bits(value, start_field::fwd_tag, 6, uint64_t(job.tag));
      put_bits(value, start_field::fwd_first, 6, uint64_t(job.first));
      put_bits(value, start_field::fwd_last, 6, uint64_t(job.last));
      dut_->start_i = value;
      break;
    }
    if (!std::any_of(active_.begin(), active_.end(),
                     [](const Job& job) { return job.start_driven && !job.start_accepted; })) {
      dut_->start_i = 0;
    }

    // Abort and output backpressure follow the job being decoded
    Job* job = current();
    dut_->line_ready_i = 1;
    dut_->fwd_ready_i = 1;
    if (abort_idle_ && !job) dut_->abort_i = 1;
    abort_idle_ = false;
    if (job) {
      if (job->policy.abort_after >= 0 && !job->aborted &&
          cycle_ >= job->start_cycle + uint64_t(job->policy.abort_after)) {
        dut_->abort_i = 1;
        job->aborted = true;
        job->abort_cycle = cycle_;
      }
      dut_->line_ready_i = !rng_.chance(uint32_t(job->policy.line_stall));
      dut_->fwd_ready_i = !rng_.chance(uint32_t(job->policy.fwd_stall));
      if ((!dut_->line_ready_i || !dut_->fwd_ready_i) && cycle_ >= job->bound_start()) job->stalls++;
    }
  }

  void send_beat(Job& job) {
    int index = job.beats_sent;
    uint8_t data[kBeatBytes];
    bool error = false;
    if (job.junk_state == 1) {
      // Beats for the setup that the real one replaces
      if (job.junk_sent == job.policy.junk_beats) {
        job.junk_state = 2;
        return;
      }
      index = job.junk_sent++;
      for (auto& b : data) b = uint8_t(rng_.next());
      error = rng_.chance(10);
    } else if (index < job.beats_total) {
      for (int i = 0; i < kBeatBytes; ++i) {
        int at = index * kBeatBytes + i;
        size_t beyond = size_t(at - job.length);
        data[i] = at < job.length                 ? job.input.stream[at]
                  : beyond < job.beyond.size() ? job.beyond[beyond]
                                               : uint8_t(rng_.next());
      }
      if (index == job.input.slverr_beat) {
        error = true;
        for (auto& b : data) b = uint8_t(rng_.next());
      }
      if (index == 0) job.first_beat_cycle = cycle_;
      job.last_beat_cycle = cycle_;
      job.beats_sent++;
    } else {
      // A beat past the stream, or past the buffer end, must be dropped
      index = rng_.chance(50) ? job.beats_total : 112 + int(rng_.below(16));
      for (auto& b : data) b = uint8_t(rng_.next());
      job.extra_sent = true;
    }
    put_bits(dut_->beat_i, beat_field::valid, 1, 1);
    put_bits(dut_->beat_i, beat_field::buffer, 1, uint64_t(job.buffer));
    put_bits(dut_->beat_i, beat_field::beat, 7, uint64_t(index));
    put_bits(dut_->beat_i, beat_field::error, 1, error);
    put_bytes(dut_->beat_i, beat_field::data, data, kBeatBytes);
  }

  void step() {
    admit();
    drive();
    half_cycle(0);
    sample();
    half_cycle(1);
    cycle_++;
    watchdog();
  }

  void sample() {
    // Start handshake
    if (get_bits(dut_->start_i, start_field::valid, 1) && dut_->start_ready_o) {
      for (Job& job : active_) {
        if (job.start_driven && !job.start_accepted) {
          job.start_accepted = true;
          job.start_cycle = cycle_;
          job.current_since = std::max(cycle_, last_done_cycle_);
          break;
        }
      }
    }

    Job* job = current();
    bool line_valid = get_bits(dut_->line_o, line_field::valid, 1);
    bool fwd_valid = get_bits(dut_->fwd_o, fwd_field::valid, 1);
    bool done_valid = get_bits(dut_->done_o, done_field::valid, 1);

    // Held payloads must not change
    if (line_held_ && (!line_valid || std::memcmp(&line_copy_, &dut_->line_o, sizeof line_copy_))) {
      global_error("line_o changed while held without ready");
    }
    if (fwd_held_ && (!fwd_valid || std::memcmp(&fwd_copy_, &dut_->fwd_o, sizeof fwd_copy_))) {
      global_error("fwd_o changed while held without ready");
    }
    if (line_valid && !line_held_) line_valid_since_ = cycle_;
    if (fwd_valid && !fwd_held_) fwd_valid_since_ = cycle_;
    line_held_ = line_valid && !dut_->line_ready_i;
    fwd_held_ = fwd_valid && !dut_->fwd_ready_i;
    if (line_held_) std::memcpy(&line_copy_, &dut_->line_o, sizeof line_copy_);
    if (fwd_held_) std::memcpy(&fwd_copy_, &dut_->fwd_o, sizeof fwd_copy_);

    if (!job) {
      if (line_valid || fwd_valid || done_valid) global_error("output valid with no job started");
      return;
    }
    if (line_valid && dut_->line_ready_i) check_line(*job);
    if (fwd_valid && dut_->fwd_ready_i) check_fwd(*job);
    if (done_valid) finish(*job);
  }

  bool stopped_by_crc(const Job& job, uint64_t since) const {
    return !job.crc_ok && job.beats_sent == job.beats_total && since > job.last_beat_cycle + kStopSlack;
  }

  bool stopped_by_abort(const Job& job, uint64_t since) const {
    return job.aborted && since > job.abort_cycle + kStopSlack;
  }

  void check_line(Job& job) {
    int line = int(get_bits(dut_->line_o, line_field::line, 6));
    if (job.lines >= kLines) {
      job.errors.push_back("more than 64 lines on line_o");
      return;
    }
    if (line != job.lines) {
      job.errors.push_back("line_o " + format_line_index(line) + " where " +
                           format_line_index(job.lines) + " was due");
    }
    job.lines++;
    job.last_line_cycle = cycle_;
    if (line >= job.good_lines) {
      totals_.lines_after_fault++;
      job.errors.push_back("line_o " + format_line_index(line) + " after the fault in " +
                           err_name(job.ref.code) + " at byte " + std::to_string(job.ref.produced));
      return;
    }
    if (stopped_by_crc(job, line_valid_since_)) {
      totals_.lines_after_fault++;
      job.errors.push_back("line_o " + format_line_index(line) + " presented after the CRC mismatch");
    }
    if (stopped_by_abort(job, line_valid_since_)) {
      job.errors.push_back("line_o " + format_line_index(line) + " presented after abort");
    }
    uint8_t data[kLineBytes];
    get_bytes(dut_->line_o, line_field::data, data, kLineBytes);
    if (std::memcmp(data, job.ref.out.data() + line * kLineBytes, kLineBytes)) {
      totals_.bad_data++;
      job.errors.push_back("line_o " + format_line_index(line) + " data differs from the page");
    }
  }

  void check_fwd(Job& job) {
    int line = int(get_bits(dut_->fwd_o, fwd_field::line, 6));
    int tag = int(get_bits(dut_->fwd_o, fwd_field::tag, 6));
    bool poison = get_bits(dut_->fwd_o, fwd_field::poison, 1);
    uint8_t data[kLineBytes];
    get_bytes(dut_->fwd_o, fwd_field::data, data, kLineBytes);
    job.last_fwd_cycle = cycle_;

    if (!job.forward) {
      job.errors.push_back("fwd_o " + format_line_index(line) + " on a job without forward");
      return;
    }
    if (tag != job.tag) job.errors.push_back("fwd_o tag " + std::to_string(tag) + " differs");
    if (line < job.first || line > job.last) {
      job.errors.push_back("fwd_o " + format_line_index(line) + " outside the range");
      return;
    }
    if (job.fwd_count[line]++) {
      job.errors.push_back("fwd_o " + format_line_index(line) + " forwarded twice");
    }

    if (poison) {
      job.fwd_poisoned++;
      if (std::any_of(data, data + kLineBytes, [](uint8_t b) { return b != 0; })) {
        job.errors.push_back("poisoned fwd_o " + format_line_index(line) + " carries data");
      }
      if (job.expect_accept && !job.aborted) {
        job.errors.push_back("fwd_o " + format_line_index(line) + " poisoned on a good stream");
      }
      return;
    }

    job.fwd_clean++;
    bool early = job.beats_sent < job.beats_total || cycle_ <= job.last_beat_cycle;
    if (!job.crc_ok || job.input.slverr_beat >= 0 || early || line >= job.good_lines ||
        stopped_by_abort(job, fwd_valid_since_)) {
      totals_.poison_leak++;
      job.errors.push_back(std::string("fwd_o ") + format_line_index(line) + " unpoisoned " +
                           (early ? "before the whole stream arrived"
                            : !job.crc_ok ? "on a CRC mismatch"
                            : job.input.slverr_beat >= 0 ? "on a stream with a far SLVERR"
                            : job.aborted ? "after abort"
                                          : "past the fault"));
      return;
    }
    if (std::memcmp(data, job.ref.out.data() + line * kLineBytes, kLineBytes)) {
      totals_.bad_data++;
      job.errors.push_back("fwd_o " + format_line_index(line) + " data differs from the page");
    }
  }

  std::set<uint32_t> allowed_codes(const Job& job) const {
    if (!job.allowed.empty()) return job.allowed;
    std::set<uint32_t> codes;
    bool format_fault = is_format_error(job.ref.code);
    if (job.input.slverr_beat >= 0) {
      codes.insert(ErrFarSlverr);
    } else if (!job.crc_ok) {
      codes.insert(ErrCrc);
    }
    if (format_fault && job.crc_ok && job.input.slverr_beat < 0) {
      codes.insert(job.ref.code);
    } else if (format_fault || job.format_past_slverr ||
               (job.input.slverr_beat < 0 && !job.crc_ok && job.ref.code != ErrNone)) {
      for (uint32_t code = ErrFmtZeroOffset; code <= ErrFmtShort; ++code) codes.insert(code);
    }
    return codes;
  }

  void finish(Job& job) {
    job.done = true;
    job.done_code = uint32_t(get_bits(dut_->done_o, done_field::code, 5));
    job.done_cycle = cycle_;
    last_done_cycle_ = cycle_;
    for (Job& next : active_) {
      if (&next != &job && next.start_accepted) next.current_since = std::max(next.current_since, cycle_);
    }
    uint32_t done_job = uint32_t(get_bits(dut_->done_o, done_field::job, 2));
    if (done_job != uint32_t(job.job_id)) job.errors.push_back("done_o job differs from start_i job");

    // Outcome
    bool accepted = job.done_code == ErrNone;
    if (job.aborted) {
      std::set<uint32_t> codes = allowed_codes(job);
      codes.insert(ErrJobTimeout);
      if (job.done_cycle <= job.abort_cycle + kStopSlack && job.expect_accept) codes.insert(ErrNone);
      if (!codes.count(job.done_code)) {
        job.errors.push_back(std::string("done code ") + err_name(job.done_code) + " after abort");
      }
    } else if (job.expect_accept) {
      if (!accepted) job.errors.push_back(std::string("good stream rejected with ") + err_name(job.done_code));
      if (job.lines != kLines) job.errors.push_back(std::to_string(job.lines) + " lines on line_o, 64 due");
    } else {
      std::set<uint32_t> codes = allowed_codes(job);
      if (accepted) {
        job.errors.push_back(std::string("bad stream accepted, expected ") + err_name(*codes.begin()));
      } else if (!codes.count(job.done_code)) {
        std::string list;
        for (uint32_t code : codes) list += std::string(list.empty() ? "" : " or ") + err_name(code);
        job.errors.push_back(std::string("done code ") + err_name(job.done_code) + ", expected " + list);
      }
    }

    // Every line of the forward range exactly once
    if (job.forward) {
      for (int line = job.first; line <= job.last; ++line) {
        if (job.fwd_count[line] == 0) {
          job.errors.push_back("fwd_o " + format_line_index(line) + " never forwarded");
          break;
        }
      }
    }

    // Cycle bound, with cycles lost to backpressure added back
    uint64_t cycles = job.done_cycle - job.bound_start();
    totals_.max_cycles = std::max(totals_.max_cycles, cycles);
    if (cycles > kBound + job.stalls) {
      totals_.over_bound++;
      job.errors.push_back("done " + std::to_string(cycles) + " cycles after start and last beat");
    }

    account(job);
  }

  void account(Job& job) {
    Totals& t = totals_;
    bool accepted = job.done && job.done_code == ErrNone;
    t.jobs++;
    t.expected_accepts += job.expect_accept;
    t.accepts += accepted;
    if (job.done && !job.aborted) {
      if (accepted == job.expect_accept) {
        t.agree++;
      } else {
        t.disagree++;
      }
      if (job.crc_ok && job.input.slverr_beat < 0) {
        t.format_streams++;
        if (accepted == job.lz4_accept) {
          t.format_agree++;
        } else if (job.ref.code == ErrFmtZeroOffset && job.lz4_accept) {
          t.zero_offset_disagree++;
        }
        if (is_format_error(job.ref.code) && !accepted) {
          t.class_checked++;
          t.class_match += job.done_code == job.ref.code;
          t.class_pairs[job.ref.code & 31][job.done_code & 31]++;
        }
      }
      if (!job.crc_ok) {
        t.crc_bad++;
        t.crc_bad_rejected += !accepted;
      }
      if (job.input.slverr_beat >= 0) {
        t.slverr++;
        t.slverr_rejected += !accepted;
      }
    }
    if (job.errors.empty()) {
      t.passed++;
    } else {
      t.failed++;
      std::string text = "job " + std::to_string(job.serial) + " " + job.name + " [" +
                         job.input.origin + "]: " + job.errors.front();
      if (job.errors.size() > 1) text += " (+" + std::to_string(job.errors.size() - 1) + " more)";
      failures_.push_back(text);
      if (verbose_) {
        for (const std::string& error : job.errors) std::printf("    %s\n", error.c_str());
      }
    }
    finished_.push_back(job);
    finished_.back().input.stream.clear();
    retire_done();
  }

  void retire_done() {
    while (!active_.empty() && active_.front().done) active_.pop_front();
  }

  void watchdog() {
    Job* job = current();
    bool hung = false;
    if (job) {
      hung = cycle_ > job->bound_start() + kBound + job->stalls + 4000;
    } else if (!active_.empty()) {
      const Job& waiting = active_.front();
      hung = waiting.setup_sent && cycle_ > waiting.setup_cycle + 8000;
    }
    if (!hung) return;

    // Count the hang against every job in flight, then start again from reset
    totals_.hangs++;
    for (Job& stuck : active_) {
      stuck.errors.push_back(stuck.start_accepted ? "hang: no done_o within the watchdog"
                                                  : "hang: start_i never accepted");
      account_hang(stuck);
    }
    active_.clear();
    reset(8);
  }

  void account_hang(Job& job) {
    totals_.jobs++;
    totals_.failed++;
    totals_.disagree += job.start_accepted;
    failures_.push_back("job " + std::to_string(job.serial) + " " + job.name + " [" + job.input.origin +
                        "]: " + job.errors.back());
    finished_.push_back(job);
  }
};

// ---------------------------------------------------------------------------
// Stimulus
// ---------------------------------------------------------------------------

std::vector<uint8_t> random_bytes(SplitMix64& rng, int count) {
  std::vector<uint8_t> bytes(static_cast<size_t>(count));
  for (auto& b : bytes) b = uint8_t(rng.next());
  return bytes;
}

Policy random_policy(SplitMix64& rng, bool allow_stress) {
  Policy policy;
  policy.beat_gap = rng.chance(40) ? 0 : int(rng.below(70));
  policy.late_start = rng.chance(20);
  policy.extra_beat = rng.chance(5);
  if (allow_stress && rng.chance(30)) {
    policy.line_stall = int(rng.below(60));
    policy.fwd_stall = int(rng.below(60));
  }
  return policy;
}

void random_range(SplitMix64& rng, Job& job, int forward_percent) {
  job.forward = rng.chance(uint32_t(forward_percent));
  job.tag = int(rng.below(64));
  job.first = int(rng.below(64));
  job.last = job.first + int(rng.below(uint32_t(64 - job.first)));
  if (rng.chance(20)) {
    job.first = 0;
    job.last = 63;
  }
}

Job make_job(const std::string& name, std::vector<uint8_t> stream, SplitMix64& rng) {
  Job job;
  job.name = name;
  job.input.stream = std::move(stream);
  job.input.crc = stream_crc(job.input.stream);
  job.input.origin = name;
  job.policy = random_policy(rng, true);
  random_range(rng, job, 70);
  return job;
}

// A match from offset 1 that ends the block legally from output position op
void finish_block(std::vector<Sequence>& sequences, int op, SplitMix64& rng) {
  Sequence tail;
  tail.offset = 1;
  tail.match = uint32_t(kPageBytes - 5 - op);
  sequences.push_back(tail);
  Sequence last;
  last.literals = random_bytes(rng, 5);
  sequences.push_back(last);
}

// Literals then matches with offsets 1 to 15 at every alignment to a 16-byte beat
std::vector<uint8_t> short_offset_stream(SplitMix64& rng, int first_offset) {
  std::vector<Sequence> sequences;
  int op = 0;
  int combination = 0;
  while (true) {
    int offset = 1 + (first_offset - 1 + combination / 16) % 15;
    int alignment = combination % 16;
    Sequence sequence;
    int literals = (alignment - op % 16 + 16) % 16;
    if (op + literals < offset) literals += 16 * ((offset - op - literals + 15) / 16);
    sequence.literals = random_bytes(rng, literals);
    sequence.offset = uint32_t(offset);
    sequence.match = uint32_t(4 + rng.below(40));
    if (op + literals + int(sequence.match) > kPageBytes - 64) break;
    op += literals + int(sequence.match);
    sequences.push_back(sequence);
    combination++;
  }
  finish_block(sequences, op, rng);
  return encode_sequences(sequences);
}

struct Directed {
  std::string name;
  std::vector<uint8_t> stream;
  std::set<uint32_t> codes;  // empty for a good stream
  int setup_length = -1;     // stored length differing from the stream
  int slverr_beat = -1;
  bool bad_crc = false;
};

std::vector<Directed> directed_cases(StreamFactory& factory, SplitMix64& rng) {
  std::vector<Directed> cases;
  auto add = [&](const std::string& name, std::vector<uint8_t> stream, std::set<uint32_t> codes) {
    Directed d;
    d.name = name;
    d.stream = std::move(stream);
    d.codes = std::move(codes);
    cases.push_back(std::move(d));
  };
  auto literal_prefix = [&](int count) {
    Sequence sequence;
    sequence.literals = random_bytes(rng, count);
    return sequence;
  };

  // Good streams
  for (int level : {0, 3, 9, 12}) {
    for (int k = 0; k < 4; ++k) {
      auto [page, stream] = factory.fitting(rng.below(uint32_t(factory.pages().size())), level);
      add("page " + factory.pages()[page].source + (level ? " hc" + std::to_string(level) : " default"),
          *stream, {});
    }
  }
  for (int first = 1; first <= 15; first += 2) {
    add("offsets from " + std::to_string(first) + " across 16-byte beats", short_offset_stream(rng, first), {});
  }
  for (int variant = 0; variant < 4; ++variant) {
    // About 1,000 short sequences, the slowest legal streams per output byte.
    // The last variant alternates in-beat and far sources, so every port of a
    // four-sequence beat reads the page buffer or the beat itself in turn.
    std::vector<Sequence> sequences;
    Sequence first = literal_prefix(16);
    first.offset = 8;
    first.match = 4;
    sequences.push_back(first);
    int op = 20;
    int literals = variant == 2 ? 1 : 0;
    while (op + literals + 4 <= kPageBytes - 12) {
      Sequence sequence = literal_prefix(literals);
      sequence.offset = variant == 1 ? 1 + rng.below(15) : 1 + rng.below(uint32_t(std::min(op, 4000)));
      if (variant == 3) {
        sequence.offset = sequences.size() % 2 ? 1 + rng.below(15) : 16 + rng.below(uint32_t(std::min(op, 4000) - 15));
      }
      sequence.match = 4;
      sequences.push_back(sequence);
      op += literals + 4;
    }
    Sequence last = literal_prefix(kPageBytes - op);
    sequences.push_back(last);
    static const char* const names[] = {"four-byte matches throughout", "four-byte matches at offsets 1 to 15",
                                        "one literal and a four-byte match throughout",
                                        "four-byte matches, short and far offsets in turn"};
    add(names[variant], encode_sequences(sequences), {});

    // The same slow stream with a fault in its last match
    if (variant == 1) {
      sequences.pop_back();
      sequences.back().offset = 0;
      sequences.push_back(last);
      add("four-byte matches at offsets 1 to 15, zero offset at the end", encode_sequences(sequences),
          {ErrFmtZeroOffset});
    }
  }
  {
    // A stream that is nothing but extension bytes after its token
    std::vector<uint8_t> stream(3584, 255);
    stream[0] = 0xf0;
    add("3,583 literal length extension bytes", stream, {ErrFmtLiteralOver, ErrFmtInputOver});
    stream[0] = 0x4f;
    stream[5] = 1;
    stream[6] = 0;
    add("match length extension bytes to the end of the stream", stream, {ErrFmtMatchOver, ErrFmtInputOver});
  }
  {
    // Exactly 3,584 bytes: long literal run, then one match and the last literals
    int literals = 3584 - 1 - 13 - 2 - 1 - 20 - 30;
    for (int tries = 0; tries < 40; ++tries) {
      std::vector<Sequence> sequences;
      Sequence run = literal_prefix(literals);
      run.offset = 1000;
      run.match = uint32_t(kPageBytes - 20 - literals);
      sequences.push_back(run);
      sequences.push_back(literal_prefix(20));
      std::vector<uint8_t> stream = encode_sequences(sequences);
      if (int(stream.size()) == 3584) {
        add("stored length 3,584", stream, {});
        break;
      }
      literals += 3584 - int(stream.size());
    }
  }
  {
    // Long extension chains on both lengths
    std::vector<Sequence> sequences;
    Sequence run = literal_prefix(1500);
    run.offset = 1500;
    run.match = 2000;
    sequences.push_back(run);
    finish_block(sequences, 3500, rng);
    add("long length extensions", encode_sequences(sequences), {});
  }

  // Format faults
  for (int at : {20, 2000}) {
    std::string where = " after " + std::to_string(at) + " bytes";
    std::vector<Sequence> sequences;
    Sequence fault = literal_prefix(at);
    fault.offset = 0;
    fault.match = 10;
    sequences.push_back(fault);
    finish_block(sequences, at + 10, rng);
    add("zero offset" + where, encode_sequences(sequences), {ErrFmtZeroOffset});

    sequences.clear();
    fault.offset = uint32_t(at + 1);
    sequences.push_back(fault);
    finish_block(sequences, at + 10, rng);
    add("offset one byte before byte 0" + where, encode_sequences(sequences), {ErrFmtOffsetRange});

    sequences.clear();
    fault.offset = 65535;
    sequences.push_back(fault);
    finish_block(sequences, at + 10, rng);
    add("offset 65535" + where, encode_sequences(sequences), {ErrFmtOffsetRange});

    sequences.clear();
    fault.offset = uint32_t(at);
    fault.match = uint32_t(kPageBytes - at + 1);
    sequences.push_back(fault);
    sequences.push_back(literal_prefix(5));
    add("match one byte past 4,096" + where, encode_sequences(sequences), {ErrFmtMatchOver});

    sequences.clear();
    fault.match = uint32_t(kPageBytes - at - 3);
    sequences.push_back(fault);
    sequences.push_back(literal_prefix(3));
    add("match into the last five bytes" + where, encode_sequences(sequences), {ErrFmtEndRule});
  }
  {
    std::vector<Sequence> sequences;
    Sequence head = literal_prefix(100);
    head.offset = 100;
    head.match = 1000;
    sequences.push_back(head);
    sequences.push_back(literal_prefix(3000));
    add("last literals past 4,096", encode_sequences(sequences), {ErrFmtLiteralOver});

    // Extension bytes that pass 4,096 long before the input runs out
    std::vector<uint8_t> stream = {0xf0};
    for (int i = 0; i < 17; ++i) stream.push_back(255);
    stream.push_back(10);
    std::vector<uint8_t> filler = random_bytes(rng, 300);
    stream.insert(stream.end(), filler.begin(), filler.end());
    add("literal length extension past 4,096", stream, {ErrFmtLiteralOver, ErrFmtInputOver});

    std::vector<uint8_t> match_stream = encode_sequences({literal_prefix(16)});
    match_stream[0] = 0x0f | (match_stream[0] & 0xf0);
    match_stream.push_back(16);
    match_stream.push_back(0);
    for (int i = 0; i < 17; ++i) match_stream.push_back(255);
    match_stream.push_back(7);
    filler = random_bytes(rng, 64);
    match_stream.insert(match_stream.end(), filler.begin(), filler.end());
    add("match length extension past 4,096", match_stream, {ErrFmtMatchOver, ErrFmtInputOver});
  }
  {
    // Reads past the stored length
    auto [page, stream] = factory.fitting(rng.below(uint32_t(factory.pages().size())), 0);
    std::vector<uint8_t> cut(stream->begin(), stream->begin() + stream->size() / 2);
    RefDecode ref = ref_decode(cut.data(), int(cut.size()));
    add("stream cut in half", cut, {ErrFmtInputOver, ErrFmtEndRule, ref.code});

    Directed shorter;
    shorter.name = "stored length 3 bytes short of the stream";
    shorter.stream = *stream;
    shorter.setup_length = int(stream->size()) - 3;
    RefDecode short_ref = ref_decode(stream->data(), shorter.setup_length);
    shorter.codes = {ErrFmtInputOver, ErrFmtEndRule, short_ref.code};
    cases.push_back(shorter);

    std::vector<uint8_t> literal_cut = encode_sequences({literal_prefix(200)});
    literal_cut.resize(literal_cut.size() - 50);
    add("stream ends inside a literal run", literal_cut, {ErrFmtInputOver});
  }
  {
    // End-of-block rules
    std::vector<Sequence> sequences;
    Sequence head = literal_prefix(10);
    head.offset = 10;
    head.match = 4000;
    sequences.push_back(head);
    Sequence end_match = literal_prefix(60);
    end_match.offset = 4;
    end_match.match = kPageBytes - 4070;
    sequences.push_back(end_match);
    add("block ends with a match", encode_sequences(sequences), {ErrFmtEndRule});

    sequences.clear();
    head.match = kPageBytes - 10 - 20;
    sequences.push_back(head);
    Sequence late = literal_prefix(10);
    late.offset = 4;
    late.match = 6;
    sequences.push_back(late);
    sequences.push_back(literal_prefix(4));
    add("match starts in the last 12 bytes", encode_sequences(sequences), {ErrFmtEndRule});

    sequences.clear();
    head.match = kPageBytes - 10 - 5;
    sequences.push_back(head);
    sequences.push_back(literal_prefix(5));
    std::vector<uint8_t> trailing = encode_sequences(sequences);
    trailing.push_back(0x00);
    add("input left after the last literals", trailing, {ErrFmtEndRule});
  }
  {
    // Short blocks
    std::vector<Sequence> sequences;
    Sequence head = literal_prefix(100);
    head.offset = 50;
    head.match = 2900;
    sequences.push_back(head);
    sequences.push_back(literal_prefix(20));
    add("block of 3,020 bytes", encode_sequences(sequences), {ErrFmtShort});
    add("one-byte stream", {0x00}, {ErrFmtShort, ErrFmtInputOver});
  }

  {
    // Several rules broken by one sequence, one case for each precedence of the specification
    auto run_to = [&](int op, std::vector<uint8_t> tail) {
      Sequence head = literal_prefix(16);
      head.offset = 1;
      head.match = uint32_t(op - 16);
      std::vector<uint8_t> stream = encode_sequences({head});
      stream.insert(stream.end(), tail.begin(), tail.end());
      return stream;
    };
    auto with_filler = [&](std::vector<uint8_t> bytes, int count) {
      std::vector<uint8_t> filler = random_bytes(rng, count);
      bytes.insert(bytes.end(), filler.begin(), filler.end());
      return bytes;
    };
    add("short literal run past the stored length and 4,096", run_to(4090, with_filler({0xe0}, 5)),
        {ErrFmtInputOver});
    add("literal length field past the stored length and 4,096", run_to(4090, with_filler({0xf0, 10}, 20)),
        {ErrFmtLiteralOver});
    add("literal run past 4,096 ending inside the stream", run_to(4090, with_filler({0xa0}, 22)),
        {ErrFmtLiteralOver});
    add("last literals ending at 4,090", run_to(4080, with_filler({0xa0}, 10)), {ErrFmtShort});
    add("zero offset on a match starting at 4,086", run_to(4086, with_filler({0x00, 0, 0}, 8)), {ErrFmtEndRule});

    std::vector<Sequence> sequences = {literal_prefix(16)};
    sequences[0].offset = 16;
    sequences[0].match = 84;
    Sequence zero = literal_prefix(4);
    zero.match = 4000;
    sequences.push_back(zero);
    sequences.push_back(literal_prefix(20));
    add("zero offset on a match past 4,096", encode_sequences(sequences), {ErrFmtZeroOffset});

    std::vector<uint8_t> stream = with_filler({0x4f}, 4);
    stream.insert(stream.end(), {50, 0});
    stream.insert(stream.end(), 10, 255);
    add("offset before byte 0 with a match length field past the stored length", stream, {ErrFmtOffsetRange});

    stream = with_filler({0x8f}, 8);
    stream.insert(stream.end(), {8, 0});
    stream.insert(stream.end(), 17, 255);
    add("match length field past 4,096 inside the stream", with_filler(stream, 100), {ErrFmtMatchOver});
    stream = with_filler({0x8f}, 8);
    stream.insert(stream.end(), {8, 0});
    stream.insert(stream.end(), 8, 255);
    add("match length field past the stored length below 4,096", stream, {ErrFmtInputOver});

    // A literal length field that passes 4,096 on its 17th byte, placed at L-17, L-16 or L-15
    for (int after : {16, 15, 14}) {
      stream = {0xf0};
      stream.insert(stream.end(), 17, 255);
      add("literal length field passing 4,096 with " + std::to_string(after) + " bytes after it",
          with_filler(stream, after), {after >= 15 ? ErrFmtLiteralOver : ErrFmtInputOver});
    }
  }

  // CRC and far errors on good streams
  for (int k = 0; k < 3; ++k) {
    auto [page, stream] = factory.fitting(rng.below(uint32_t(factory.pages().size())), k ? 9 : 0);
    Directed crc;
    crc.name = "CRC mismatch " + factory.pages()[page].source;
    crc.stream = *stream;
    crc.bad_crc = true;
    crc.codes = {ErrCrc};
    cases.push_back(crc);

    int beats = int((stream->size() + 31) / 32);
    Directed slverr = crc;
    slverr.bad_crc = false;
    slverr.codes = {ErrFarSlverr};
    slverr.name = "far SLVERR on beat " + std::to_string(beats / 2) + " " + factory.pages()[page].source;
    slverr.slverr_beat = beats / 2;
    cases.push_back(slverr);
    slverr.name = "far SLVERR on the last beat " + factory.pages()[page].source;
    slverr.slverr_beat = beats - 1;
    cases.push_back(slverr);
    slverr.name = "far SLVERR on beat 0 " + factory.pages()[page].source;
    slverr.slverr_beat = 0;
    cases.push_back(slverr);
  }

  // The reference decoder must reach the same verdict as each crafted case
  for (Directed& d : cases) {
    int length = d.setup_length > 0 ? d.setup_length : int(d.stream.size());
    RefDecode ref = ref_decode(d.stream.data(), length);
    bool good = d.codes.empty();
    bool faulted = d.bad_crc || d.slverr_beat >= 0;
    if ((good || faulted) ? ref.code != ErrNone : !d.codes.count(ref.code)) {
      std::printf("bench error: case %s decodes to %s in the reference\n", d.name.c_str(), err_name(ref.code));
      d.name = "BENCH ERROR " + d.name;
    } else if (!good && !faulted) {
      d.codes = {ref.code};
    }
  }
  return cases;
}

Job directed_job(const Directed& d, SplitMix64& rng, bool stressed) {
  Job job;
  job.name = d.name;
  job.input.origin = d.name;
  job.input.stream = d.stream;
  if (d.setup_length > 0) {
    job.beyond.assign(d.stream.begin() + d.setup_length, d.stream.end());
    job.input.stream.resize(size_t(d.setup_length));
  }
  job.input.crc = stream_crc(job.input.stream) ^ (d.bad_crc ? 0x00010000u : 0);
  job.input.slverr_beat = d.slverr_beat;
  job.allowed = d.codes;
  if (stressed) job.policy = random_policy(rng, true);
  job.forward = true;
  random_range(rng, job, 100);
  if (!stressed) {
    job.first = 0;
    job.last = 63;
  }
  return job;
}

// ---------------------------------------------------------------------------
// Runs
// ---------------------------------------------------------------------------

int report(Bench& bench, const char* title, size_t max_print = 40) {
  Totals& t = bench.totals();
  size_t shown = 0;
  for (const std::string& failure : bench.failures()) {
    if (shown++ == max_print) {
      std::printf("  ... %zu more failures\n", bench.failures().size() - max_print);
      break;
    }
    std::printf("  FAIL %s\n", failure.c_str());
  }
  std::printf("%s: %llu jobs, %llu passed, %llu failed, %llu hangs, %llu assertion failures\n", title,
              (unsigned long long)t.jobs, (unsigned long long)t.passed, (unsigned long long)t.failed,
              (unsigned long long)t.hangs, (unsigned long long)t.assertion_failures);
  return t.failed || t.hangs || t.assertion_failures || !bench.failures().empty() || t.jobs == 0;
}

// Every crafted case runs clean, then with gaps and backpressure
int run_directed(uint64_t seed, const std::vector<Page>& pages) {
  StreamFactory factory(pages);
  SplitMix64 rng(seed);
  std::vector<Directed> cases = directed_cases(factory, rng);
  Bench bench(seed, true);
  size_t before = bench.failures().size();

  for (const Directed& d : cases) {
    for (bool stressed : {false, true}) {
      bench.submit(directed_job(d, rng, stressed));
      bench.drain();
      const Job& job = bench.finished().back();
      bool ok = bench.failures().size() == before;
      before = bench.failures().size();
      std::printf("%-4s %-70s %s %s, %d lines, %d forwarded, %llu cycles\n", ok ? "ok" : "FAIL",
                  d.name.substr(0, 70).c_str(), stressed ? "stressed" : "clean   ",
                  job.done ? err_name(job.done_code) : "no done", job.lines, job.fwd_clean + job.fwd_poisoned,
                  (unsigned long long)(job.done ? job.done_cycle - job.bound_start() : 0));
    }
  }

  // Both buffers in use, back to back
  for (int k = 0; k < 12; ++k) {
    const Directed& d = cases[rng.below(uint32_t(cases.size()))];
    bench.submit(directed_job(d, rng, true));
  }
  bench.drain();
  std::printf("%-4s back-to-back jobs over both stream buffers\n",
              bench.failures().size() == before ? "ok" : "FAIL");
  before = bench.failures().size();

  // Abort with no job in the decoder, before and after a setup
  for (int k = 0; k < 2; ++k) {
    auto [page, stream] = factory.fitting(rng.below(uint32_t(pages.size())), 0);
    bench.idle(3);
    bench.abort_while_idle();
    Job job = make_job("job after an idle abort", *stream, rng);
    job.policy.late_start = k;
    bench.submit(job);
    bench.idle(1 + k * 10);
    bench.abort_while_idle();
    bench.drain();
  }
  std::printf("%-4s abort with no job started\n", bench.failures().size() == before ? "ok" : "FAIL");
  before = bench.failures().size();

  // A buffer set up again before its start: the second setup wins
  for (int junk : {0, 1, 7, 40}) {
    auto [page, stream] = factory.fitting(rng.below(uint32_t(pages.size())), 3);
    Job job = make_job("setup again after " + std::to_string(junk) + " beats", *stream, rng);
    job.policy.junk_beats = junk;
    bench.submit(job);
  }
  bench.drain();
  std::printf("%-4s buffer set up again before its start\n", bench.failures().size() == before ? "ok" : "FAIL");
  before = bench.failures().size();

  // Beats past the stream and past the buffer end, which must be dropped
  for (int k = 0; k < 6; ++k) {
    auto [page, stream] = factory.fitting(rng.below(uint32_t(pages.size())), 0);
    Job job = make_job("extra beat after the stream", *stream, rng);
    job.policy = Policy{};
    job.policy.extra_beat = true;
    job.policy.late_start = k % 2;
    bench.submit(job);
  }
  bench.drain();
  std::printf("%-4s beats past the stream and past the buffer end\n",
              bench.failures().size() == before ? "ok" : "FAIL");
  before = bench.failures().size();

  // Abort at a spread of points during decode and forwarding
  for (int after : {0, 1, 5, 40, 120, 250, 400}) {
    auto [page, stream] = factory.fitting(rng.below(uint32_t(pages.size())), 0);
    Job job = make_job("abort " + std::to_string(after) + " cycles after start", *stream, rng);
    job.forward = true;
    job.policy.abort_after = after;
    job.policy.solo = true;
    bench.submit(job);
    bench.drain();
    const Job& done = bench.finished().back();
    std::printf("%-4s abort %3d cycles after start: %s, %d forwarded (%d poisoned)\n",
                bench.failures().size() == before ? "ok" : "FAIL", after,
                done.done ? err_name(done.done_code) : "no done", done.fwd_clean + done.fwd_poisoned,
                done.fwd_poisoned);
    before = bench.failures().size();
  }

  // Reset during decode, then a job in the first cycle after reset
  for (int at : {3, 60, 200}) {
    auto [page, stream] = factory.fitting(rng.below(uint32_t(pages.size())), 0);
    bench.submit(make_job("before reset", *stream, rng));
    bench.submit(make_job("before reset", *stream, rng));
    bench.idle(at);
    bench.reset_now(4);
    Job after = make_job("first job after reset", *stream, rng);
    after.policy = Policy{};
    bench.submit(after);
    bench.drain();
    std::printf("%-4s reset %d cycles into traffic, then a job at once\n",
                bench.failures().size() == before ? "ok" : "FAIL", at);
    before = bench.failures().size();
  }
  return report(bench, "decomp directed");
}

int run_corpus(uint64_t seed, const std::vector<Page>& pages, int levels_wanted) {
  StreamFactory factory(pages);
  SplitMix64 rng(seed);
  Bench bench(seed, false);
  const int levels[] = {0, 3, 9, 12};
  size_t streams = 0, skipped = 0;
  for (int l = 0; l < levels_wanted; ++l) {
    for (size_t page = 0; page < pages.size(); ++page) {
      const std::vector<uint8_t>& stream = factory.compressed(page, levels[l]);
      if (stream.empty()) {
        skipped++;
        continue;
      }
      Job job = make_job(pages[page].source + (levels[l] ? " hc" + std::to_string(levels[l]) : " default"),
                         stream, rng);
      if (rng.chance(4)) {
        job.policy.abort_after = int(rng.below(500));
        job.policy.solo = true;
        job.name += " aborted";
      }
      bench.submit(job);
      streams++;
    }
  }
  bench.drain();
  std::printf("corpus streams: %zu decoded, %zu over 3,584 bytes not used\n", streams, skipped);
  return report(bench, "decomp corpus");
}

uint64_t median(std::vector<uint64_t> values) {
  if (values.empty()) return 0;
  std::sort(values.begin(), values.end());
  return values[values.size() / 2];
}

// First beat to last line, beats back to back, no backpressure
int run_latency(uint64_t seed, const std::vector<Page>& pages) {
  StreamFactory factory(pages);
  SplitMix64 rng(seed);
  Bench bench(seed, false);
  for (size_t page = 0; page < pages.size(); ++page) {
    if (pages[page].kind != PageClass::Elf && pages[page].kind != PageClass::Python) continue;
    const std::vector<uint8_t>& stream = factory.compressed(page, 0);
    if (stream.empty()) continue;
    Job job = make_job(pages[page].source, stream, rng);
    job.policy = Policy{};
    job.policy.solo = true;
    job.forward = true;
    job.tag = 1;
    job.first = 63;
    job.last = 63;
    bench.submit(job);
  }
  bench.drain();

  std::map<PageClass, std::vector<uint64_t>> to_line, to_fwd, to_done;
  std::map<std::string, PageClass> kind_of;
  for (const Page& page : pages) kind_of[page.source] = page.kind;
  for (const Job& job : bench.finished()) {
    if (!job.done || job.done_code != ErrNone) continue;
    PageClass kind = kind_of[job.name];
    to_line[kind].push_back(job.last_line_cycle - job.first_beat_cycle + 1);
    to_fwd[kind].push_back(job.last_fwd_cycle - job.first_beat_cycle + 1);
    to_done[kind].push_back(job.done_cycle - job.first_beat_cycle + 1);
  }
  for (PageClass kind : {PageClass::Elf, PageClass::Python}) {
    std::vector<uint64_t>& lines = to_line[kind];
    if (lines.empty()) continue;
    std::printf(
        "decode latency %s (LZ4_compress_default, %zu pages), first beat to last line: max %llu, median %llu; "
        "to line 63 forwarded: max %llu, median %llu; to done: max %llu cycles\n",
        page_class_name(kind), lines.size(), (unsigned long long)*std::max_element(lines.begin(), lines.end()),
        (unsigned long long)median(lines),
        (unsigned long long)*std::max_element(to_fwd[kind].begin(), to_fwd[kind].end()),
        (unsigned long long)median(to_fwd[kind]),
        (unsigned long long)*std::max_element(to_done[kind].begin(), to_done[kind].end()));
  }
  return report(bench, "decomp latency");
}

// Sequences of an LZ4 block, one per token
unsigned block_sequences(const std::vector<uint8_t>& block) {
  size_t at = 0;
  unsigned sequences = 0;
  auto skip_length = [&](unsigned nibble) {
    size_t total = nibble;
    if (nibble == 15) {
      while (at < block.size()) {
        uint8_t more = block[at++];
        total += more;
        if (more != 255) break;
      }
    }
    return total;
  };
  while (at < block.size()) {
    uint8_t token = block[at++];
    sequences++;
    at += skip_length(token >> 4);
    if (at >= block.size()) break;
    at += 2;
    skip_length(token & 15);
  }
  return sequences;
}

// The latency run on the distinct ELF pages whose LZ4_compress_default blocks
// hold the most sequences, each alone, line 63 forwarded
int run_latency_dense(uint64_t seed, size_t elf_pages, size_t count) {
  CorpusOptions options;
  options.elf_pages = elf_pages;
  options.python_pages = 0;
  options.zero_pages = options.random_pages = options.repeat_pages = 0;
  std::vector<Page> pages;
  try {
    pages = build_corpus(options);
  } catch (const std::exception& error) {
    std::printf("FAIL %s\n", error.what());
    return 2;
  }
  StreamFactory factory(pages);
  SplitMix64 rng(seed);
  Bench bench(seed, false);

  struct Ranked {
    size_t page;
    unsigned sequences;
  };
  std::vector<Ranked> ranked;
  std::set<std::array<uint8_t, 4096>> seen;
  for (size_t page = 0; page < pages.size(); ++page) {
    if (!seen.insert(pages[page].bytes).second) continue;
    const std::vector<uint8_t>& stream = factory.compressed(page, 0);
    if (stream.empty()) continue;
    ranked.push_back(Ranked{page, block_sequences(stream)});
  }
  std::sort(ranked.begin(), ranked.end(), [&](const Ranked& a, const Ranked& b) {
    return a.sequences != b.sequences ? a.sequences > b.sequences : pages[a.page].source < pages[b.page].source;
  });
  if (ranked.size() < count) {
    std::printf("FAIL only %zu compressible ELF pages\n", ranked.size());
    return 1;
  }
  ranked.resize(count);

  std::map<std::string, unsigned> sequences_of;
  for (const Ranked& entry : ranked) {
    const Page& page = pages[entry.page];
    sequences_of[page.source] = entry.sequences;
    Job job = make_job(page.source, factory.compressed(entry.page, 0), rng);
    job.policy = Policy{};
    job.policy.solo = true;
    job.forward = true;
    job.tag = 1;
    job.first = 63;
    job.last = 63;
    bench.submit(job);
  }
  bench.drain();

  std::vector<uint64_t> to_line, to_fwd;
  for (const Job& job : bench.finished()) {
    if (!job.done || job.done_code != ErrNone) continue;
    uint64_t line = job.last_line_cycle - job.first_beat_cycle + 1;
    uint64_t fwd = job.last_fwd_cycle - job.first_beat_cycle + 1;
    to_line.push_back(line);
    to_fwd.push_back(fwd);
    std::printf("dense page %u sequences, %d bytes: first beat to last line %llu, to line 63 forwarded %llu\n",
                sequences_of[job.name], job.length, (unsigned long long)line, (unsigned long long)fwd);
  }
  if (!to_line.empty()) {
    std::printf("decode latency, the %zu densest ELF pages of %zu, first beat to last line: max %llu, median %llu; "
                "to line 63 forwarded: max %llu, median %llu\n",
                count, elf_pages, (unsigned long long)*std::max_element(to_line.begin(), to_line.end()),
                (unsigned long long)median(to_line),
                (unsigned long long)*std::max_element(to_fwd.begin(), to_fwd.end()),
                (unsigned long long)median(to_fwd));
  }
  return report(bench, "decomp latency dense");
}

// The slowest legal streams per output byte: a one-byte literal, then
// zero-literal four-byte matches at offset 1 or at offsets 1 to 15, and the
// last literals
std::vector<uint8_t> minimum_sequence_stream(SplitMix64& rng, bool offset_one) {
  std::vector<Sequence> sequences;
  Sequence first;
  first.literals = random_bytes(rng, 1);
  first.offset = 1;
  first.match = 4;
  sequences.push_back(first);
  int op = 5;
  while (op <= kPageBytes - 12 && op + 4 <= kPageBytes - 5) {
    Sequence sequence;
    sequence.offset = offset_one ? 1 : 1 + rng.below(uint32_t(std::min(op, 15)));
    sequence.match = 4;
    sequences.push_back(sequence);
    op += 4;
  }
  Sequence last;
  last.literals = random_bytes(rng, kPageBytes - op);
  sequences.push_back(last);
  return encode_sequences(sequences);
}

// Worst legal streams, first beat to done, beats back to back
int run_worst(uint64_t seed) {
  SplitMix64 rng(seed);
  Bench bench(seed, true);
  const std::pair<const char*, bool> kinds[] = {{"minimum sequences at offsets 1 to 15", false},
                                                {"four-byte matches at offset 1", true}};
  bool in_bound = true;
  for (const auto& [name, offset_one] : kinds) {
    for (int repeat = 0; repeat < 4; ++repeat) {
      Job job = make_job(name, minimum_sequence_stream(rng, offset_one), rng);
      job.policy = Policy{};
      job.policy.solo = true;
      job.forward = true;
      job.tag = 1;
      job.first = 0;
      job.last = 63;
      bench.submit(job);
      bench.drain();
      const Job& done = bench.finished().back();
      bool accepted = done.done && done.done_code == ErrNone;
      uint64_t cycles = done.done ? done.done_cycle - done.first_beat_cycle + 1 : 0;
      bool ok = accepted && done.lz4_accept && cycles <= kWorstStreamBound;
      in_bound = in_bound && ok;
      std::printf("%-4s %s, %d bytes: %s, first beat to done %llu cycles (bound %llu)\n", ok ? "ok" : "FAIL",
                  name, done.length, done.done ? err_name(done.done_code) : "no done", (unsigned long long)cycles,
                  (unsigned long long)kWorstStreamBound);
    }
  }
  int failed = report(bench, "decomp worst streams");
  return failed || !in_bound;
}

// Streams aimed at the planner's four-sequence beats
std::vector<Directed> planner_cases(SplitMix64& rng) {
  std::vector<Directed> cases;
  auto add = [&](const std::string& name, const std::vector<Sequence>& sequences, std::set<uint32_t> codes) {
    Directed d;
    d.name = name;
    d.stream = encode_sequences(sequences);
    d.codes = std::move(codes);
    cases.push_back(std::move(d));
  };
  auto literals = [&](int count) {
    Sequence sequence;
    sequence.literals = random_bytes(rng, count);
    return sequence;
  };
  auto match = [&](int literal_count, int offset, int length) {
    Sequence sequence = literals(literal_count);
    sequence.offset = uint32_t(offset);
    sequence.match = uint32_t(length);
    return sequence;
  };
  auto close = [&](std::vector<Sequence>& sequences, int op) { sequences.push_back(literals(kPageBytes - op)); };

  // Groups of four matches, each copying from the ones before it in the beat
  const std::vector<std::array<int, 4>> chains = {
      {4, 4, 4, 4}, {4, 8, 12, 16}, {3, 7, 11, 15}, {1, 5, 9, 13}, {2, 6, 3, 1}, {5, 9, 14, 2}};
  for (size_t variant = 0; variant < chains.size(); ++variant) {
    std::vector<Sequence> sequences = {match(16, 8, 4)};
    int op = 20;
    while (op + 16 <= kPageBytes - 12) {
      for (int offset : chains[variant]) {
        sequences.push_back(match(0, offset, 4));
        op += 4;
      }
    }
    close(sequences, op);
    std::string offsets;
    for (int offset : chains[variant]) offsets += (offsets.empty() ? "" : ",") + std::to_string(offset);
    add("four in-beat matches a beat, offsets " + offsets, sequences, {});
  }

  // Offsets 1 to 15 from every position of a beat, each match crossing into the next beat
  for (int offset = 1; offset <= 15; ++offset) {
    std::vector<Sequence> sequences = {match(16, 8, 4)};
    int op = 20;
    int position = 0;
    while (op + 40 <= kPageBytes - 12) {
      int literal_count = (position - op % 16 + 16) % 16;
      int length = 16 - position + 1 + int(rng.below(8));
      sequences.push_back(match(literal_count, offset, std::max(4, length)));
      op += literal_count + std::max(4, length);
      sequences.push_back(match(0, 1 + int(rng.below(15)), 4));
      op += 4;
      position = (position + 1) % 16;
    }
    close(sequences, op);
    add("offset " + std::to_string(offset) + " crossing a beat at every position", sequences, {});
  }

  // A literal run ending mid-beat, then three short matches near and far
  for (int end = 1; end <= 15; ++end) {
    std::vector<Sequence> sequences = {match(16, 8, 4)};
    int op = 20;
    while (op + 64 <= kPageBytes - 12) {
      int run = end + int(rng.below(2)) * 16;
      sequences.push_back(match(run, 1 + int(rng.below(15)), 4));
      op += run + 4;
      for (int k = 0; k < 3; ++k) {
        int offset = k == 1 ? 16 + int(rng.below(uint32_t(op - 16))) : 1 + int(rng.below(15));
        sequences.push_back(match(0, offset, 4 + int(rng.below(2))));
        op += int(sequences.back().match);
      }
      sequences.push_back(match(0, 16 + int(rng.below(uint32_t(op - 16))), 24));
      op += 24;
    }
    close(sequences, op);
    add("literal runs of " + std::to_string(end) + " or " + std::to_string(end + 16) + " bytes, three short matches", sequences, {});
  }

  // Matches reaching back exactly to byte 0, alone and in every slot of a beat
  for (int slot = 0; slot < 4; ++slot) {
    std::vector<Sequence> sequences = {match(5, 5, 4)};
    int op = 9;
    while (op + 24 <= kPageBytes - 12) {
      for (int k = 0; k < 4; ++k) {
        int offset = k == slot ? op : 1 + int(rng.below(uint32_t(std::min(op, 15))));
        sequences.push_back(match(0, offset, 4));
        op += 4;
      }
      int literal_count = int(rng.below(3));
      sequences.push_back(match(literal_count, op + literal_count, 4 + int(rng.below(4))));
      op += literal_count + int(sequences.back().match);
    }
    close(sequences, op);
    add("match back to byte 0 in slot " + std::to_string(slot), sequences, {});
  }

  // A malformed sequence after a run of four-byte matches, at every slot of a beat
  for (int fault = 0; fault < 3; ++fault) {
    for (int shift = 0; shift < 8; ++shift) {
      std::vector<Sequence> sequences = {match(16, 8, 4)};
      int op = 20;
      for (int k = 0; k < 64 + shift; ++k) {
        sequences.push_back(match(0, 1 + int(rng.below(15)), 4));
        op += 4;
      }
      std::set<uint32_t> codes;
      if (fault == 0) {
        sequences.push_back(match(0, 0, 4));
        codes = {ErrFmtZeroOffset};
      } else if (fault == 1) {
        sequences.push_back(match(0, op + 1, 4));
        codes = {ErrFmtOffsetRange};
      } else {
        sequences.push_back(match(0, 4, kPageBytes));
        codes = {ErrFmtMatchOver};
      }
      for (int k = 0; k < 6; ++k) sequences.push_back(match(0, 1 + int(rng.below(15)), 4));
      sequences.push_back(literals(8));
      static const char* const names[] = {"zero offset", "offset before byte 0", "match past 4,096"};
      add(std::string(names[fault]) + " after " + std::to_string(64 + shift) + " four-byte matches", sequences,
          codes);
    }
  }

  // The last literals inside a merged beat, and a late match in one
  for (int lead = 0; lead < 8; ++lead) {
    std::vector<Sequence> sequences = {match(16, 8, 4)};
    int op = 20;
    int last_start = kPageBytes - 12 - lead % 4;
    int filler = last_start - 8 - op;
    sequences.push_back(match(filler % 16 + 16, 16, filler - filler % 16 - 16));
    op += filler;
    sequences.push_back(match(0, 1 + int(rng.below(15)), 4));
    sequences.push_back(match(0, 1 + int(rng.below(15)), 4));
    op += 8;
    if (lead < 4) {
      sequences.push_back(match(0, 1 + int(rng.below(15)), 4));
      op += 4;
      close(sequences, op);
      add("last literals after three merged matches, " + std::to_string(kPageBytes - op) + " bytes", sequences, {});
    } else {
      int length = kPageBytes - 4 + (lead - 4) - op;
      sequences.push_back(match(0, 1 + int(rng.below(15)), length));
      op += length;
      close(sequences, op);
      add("merged match leaving " + std::to_string(kPageBytes - op) + " last literals", sequences, {ErrFmtEndRule});
    }
  }

  // Every expectation comes from the reference decoder and liblz4, never the design
  for (Directed& d : cases) {
    RefDecode ref = ref_decode(d.stream.data(), int(d.stream.size()));
    bool good = d.codes.empty();
    if (good ? ref.code != ErrNone : !d.codes.count(ref.code)) {
      std::printf("bench error: case %s decodes to %s in the reference\n", d.name.c_str(), err_name(ref.code));
      d.name = "BENCH ERROR " + d.name;
    } else if (!good) {
      d.codes = {ref.code};
    }
    if (int(d.stream.size()) > kStreamMaxBytes) {
      std::printf("bench error: case %s is %zu bytes\n", d.name.c_str(), d.stream.size());
      d.name = "BENCH ERROR " + d.name;
    }
  }
  return cases;
}

int run_planner(uint64_t seed) {
  SplitMix64 rng(seed);
  std::vector<Directed> cases = planner_cases(rng);
  Bench bench(seed, true);
  size_t before = bench.failures().size();
  bool sane = true;
  for (const Directed& d : cases) {
    sane = sane && d.name.rfind("BENCH ERROR", 0) != 0;
    for (bool stressed : {false, true}) {
      bench.submit(directed_job(d, rng, stressed));
      bench.drain();
      const Job& job = bench.finished().back();
      bool ok = bench.failures().size() == before;
      before = bench.failures().size();
      std::printf("%-4s %-70s %s %s, %d lines, %d forwarded, %llu cycles\n", ok ? "ok" : "FAIL",
                  d.name.substr(0, 70).c_str(), stressed ? "stressed" : "clean   ",
                  job.done ? err_name(job.done_code) : "no done", job.lines, job.fwd_clean + job.fwd_poisoned,
                  (unsigned long long)(job.done ? job.done_cycle - job.bound_start() : 0));
    }
  }
  return report(bench, "decomp planner") || !sane;
}

// One shard of the fuzz run
Totals fuzz_shard(uint64_t seed, uint64_t first, uint64_t count, const std::vector<Page>& pages,
                  FILE* log, int print_limit, int hex_limit) {
  StreamFactory factory(pages);
  SplitMix64 rng(seed ^ (first * 0x9e3779b97f4a7c15ULL));
  Bench bench(seed + first, false);
  uint64_t index = first;
  std::map<uint64_t, uint64_t> serial_to_index;
  size_t reported = 0;
  int printed = 0;
  int hex_printed = 0;

  auto flush_failures = [&]() {
    for (; reported < bench.failures().size(); ++reported) {
      if (printed++ < print_limit) std::fprintf(log, "  FAIL %s\n", bench.failures()[reported].c_str());
    }
  };

  while (index < first + count) {
    // Keep a few jobs queued so both buffers stay busy
    for (int k = 0; k < 4 && index < first + count; ++k, ++index) {
      Job job;
      job.input = factory.fuzz_case(seed, index);
      job.name = "stream " + std::to_string(index);
      job.policy = random_policy(rng, rng.chance(30));
      random_range(rng, job, 60);
      bench.submit(job);
    }
    bench.drain();

    // Every disagreement with liblz4, with its seed and index, and the first streams in hex
    for (const Job& job : bench.finished()) {
      bool accepted = job.done && job.done_code == ErrNone;
      if (!job.done || job.aborted || !job.crc_ok || job.input.slverr_beat >= 0 || accepted == job.lz4_accept) {
        continue;
      }
      std::fprintf(log, "  disagree %s: design %s, LZ4_decompress_safe %s%s [%s] seed %llu\n", job.name.c_str(),
                   err_name(job.done_code), job.lz4_accept ? "accepts" : "rejects",
                   job.ref.code == ErrFmtZeroOffset ? " (zero offset)" : "", job.input.origin.c_str(),
                   (unsigned long long)seed);
      if (hex_printed++ < hex_limit) {
        StreamCase again = factory.fuzz_case(seed, std::stoull(job.name.substr(7)));
        std::fprintf(log, "    stream %s\n", to_hex(again.stream).c_str());
      }
    }
    bench.finished().clear();
    flush_failures();

    // A broken design would otherwise keep the run going for hours, one watchdog at a time
    if (bench.totals().failed > 500) {
      std::fprintf(log, "  shard stopped after %llu failures, %llu streams not run\n",
                   (unsigned long long)bench.totals().failed, (unsigned long long)(first + count - index));
      break;
    }
  }
  flush_failures();
  return bench.totals();
}

void print_fuzz_summary(const char* title, const Totals& t, uint64_t streams) {
  double agree = t.jobs ? 100.0 * double(t.agree) / double(t.jobs) : 0.0;
  double format = t.format_streams ? 100.0 * double(t.format_agree) / double(t.format_streams) : 0.0;
  std::printf("%s: %llu streams, %llu checked, %llu failed, %llu hangs, %llu assertion failures\n", title,
              (unsigned long long)streams, (unsigned long long)t.jobs, (unsigned long long)t.failed,
              (unsigned long long)t.hangs, (unsigned long long)t.assertion_failures);
  std::printf("%s: accept/reject vs LZ4_decompress_safe on %llu streams with a matching CRC: %llu agree (%.3f%%), "
              "%llu disagree of which %llu zero offsets\n",
              title, (unsigned long long)t.format_streams, (unsigned long long)t.format_agree, format,
              (unsigned long long)(t.format_streams - t.format_agree), (unsigned long long)t.zero_offset_disagree);
  std::printf("%s: outcome vs expected (CRC and far SLVERR included): %llu of %llu (%.3f%%); "
              "stale CRC rejected %llu of %llu; far SLVERR rejected %llu of %llu; error class equal on %llu of %llu\n",
              title, (unsigned long long)t.agree, (unsigned long long)t.jobs, agree,
              (unsigned long long)t.crc_bad_rejected, (unsigned long long)t.crc_bad,
              (unsigned long long)t.slverr_rejected, (unsigned long long)t.slverr,
              (unsigned long long)t.class_match, (unsigned long long)t.class_checked);
  for (int ref = 0; ref < 32; ++ref) {
    for (int seen = 0; seen < 32; ++seen) {
      if (ref != seen && t.class_pairs[ref][seen]) {
        std::printf("%s: reference %s, design %s on %llu streams\n", title, err_name(uint32_t(ref)),
                    err_name(uint32_t(seen)), (unsigned long long)t.class_pairs[ref][seen]);
      }
    }
  }
  std::printf("%s: lines after a fault %llu, wrong data %llu, unpoisoned forwards that should not be %llu, "
              "over 1,200 cycles %llu, longest %llu cycles\n",
              title, (unsigned long long)t.lines_after_fault, (unsigned long long)t.bad_data,
              (unsigned long long)t.poison_leak, (unsigned long long)t.over_bound, (unsigned long long)t.max_cycles);
}

bool write_all(int fd, const void* data, size_t size) {
  const char* at = static_cast<const char*>(data);
  while (size) {
    ssize_t done = write(fd, at, size);
    if (done <= 0) return false;
    at += done;
    size -= size_t(done);
  }
  return true;
}

ssize_t read_all(int fd, void* data, size_t size) {
  char* at = static_cast<char*>(data);
  size_t got = 0;
  while (got < size) {
    ssize_t chunk = read(fd, at + got, size - got);
    if (chunk <= 0) break;
    got += size_t(chunk);
  }
  return ssize_t(got);
}

int run_fuzz(uint64_t seed, uint64_t first, uint64_t count, int shards, const std::vector<Page>& pages,
             int print_limit, int hex_limit) {
  shards = std::max(1, std::min<int>(shards, int(count)));
  uint64_t per_shard = (count + uint64_t(shards) - 1) / uint64_t(shards);
  std::vector<std::pair<pid_t, int>> children;
  for (int shard = 0; shard < shards; ++shard) {
    uint64_t shard_first = first + uint64_t(shard) * per_shard;
    uint64_t shard_count = std::min(per_shard, first + count - shard_first);
    int channel[2];
    if (pipe(channel) != 0) return 2;
    std::fflush(stdout);
    pid_t pid = fork();
    if (pid == 0) {
      // The shard log goes back after its totals, so shards never interleave their lines
      close(channel[0]);
      coverage_part = "_shard" + std::to_string(shard);
      char* text = nullptr;
      size_t text_size = 0;
      FILE* log = open_memstream(&text, &text_size);
      Totals totals = fuzz_shard(seed, shard_first, shard_count, pages, log, print_limit / shards + 1, hex_limit);
      std::fclose(log);
      bool ok = write_all(channel[1], &totals, sizeof totals) && write_all(channel[1], text, text_size);
      _exit(ok ? 0 : 3);
    }
    close(channel[1]);
    children.emplace_back(pid, channel[0]);
  }

  Totals total;
  int lost = 0;
  for (auto [pid, channel] : children) {
    Totals part;
    ssize_t got = read_all(channel, &part, sizeof part);
    char buffer[65536];
    ssize_t chunk;
    while ((chunk = read(channel, buffer, sizeof buffer)) > 0) std::fwrite(buffer, 1, size_t(chunk), stdout);
    close(channel);
    int status = 0;
    waitpid(pid, &status, 0);
    if (got != ssize_t(sizeof part) || !WIFEXITED(status) || WEXITSTATUS(status) != 0) {
      lost++;
      continue;
    }
    total.add(part);
  }
  if (lost) std::printf("fuzz: %d shards died without a result\n", lost);
  print_fuzz_summary("decomp fuzz", total, count);

  bool rate_ok = total.format_streams && total.format_agree * 1000 >= total.format_streams * 999;
  if (!rate_ok) std::printf("decomp fuzz: agreement with LZ4_decompress_safe is under 99.9%%\n");
  bool clean = !lost && !total.failed && !total.hangs && !total.assertion_failures && total.jobs == count;
  std::printf("decomp fuzz result: %s\n", clean && rate_ok ? "PASS" : "FAIL");
  return clean && rate_ok ? 0 : 1;
}

}  // namespace

int main(int argc, char** argv) {
  command_argc = argc;
  command_argv = argv;
  std::string mode = "directed";
  uint64_t seed = 1, first = 0, count = 2000;
  int shards = 1, levels = 4, print_limit = 100, hex_limit = 2;
  bool list_files = true;
  size_t elf_pages = 1024, dense_count = 16;
  for (int i = 1; i < argc; ++i) {
    std::string arg = argv[i];
    auto value = [&]() { return i + 1 < argc ? std::string(argv[++i]) : std::string(); };
    if (arg == "--mode") mode = value();
    else if (arg == "--seed") seed = std::stoull(value());
    else if (arg == "--first") first = std::stoull(value());
    else if (arg == "--count") count = std::stoull(value());
    else if (arg == "--jobs") shards = std::stoi(value());
    else if (arg == "--levels") levels = std::max(1, std::min(4, std::stoi(value())));
    else if (arg == "--print") print_limit = std::stoi(value());
    else if (arg == "--hex") hex_limit = std::stoi(value());
    else if (arg == "--no-files") list_files = false;
    else if (arg == "--elf-pages") elf_pages = std::stoull(value());
    else if (arg == "--dense") dense_count = std::stoull(value());
  }
  if (shards <= 0) shards = int(sysconf(_SC_NPROCESSORS_ONLN));

  if (mode == "latency_dense") return run_latency_dense(seed, elf_pages, dense_count);

  std::vector<Page> pages;
  try {
    pages = build_corpus(CorpusOptions{});
  } catch (const std::exception& error) {
    std::printf("FAIL %s\n", error.what());
    return 2;
  }
  print_corpus_summary(stdout, pages, list_files);

  if (mode == "directed") return run_directed(seed, pages);
  if (mode == "corpus") return run_corpus(seed, pages, levels);
  if (mode == "latency") return run_latency(seed, pages);
  if (mode == "worst") return run_worst(seed);
  if (mode == "planner") return run_planner(seed);
  if (mode == "fuzz") return run_fuzz(seed, first, count, shards, pages, print_limit, hex_limit);
  std::printf("unknown mode %s\n", mode.c_str());
  return 2;
}
