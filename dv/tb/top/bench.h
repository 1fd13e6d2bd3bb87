// Testbench around mtc_top: clocking, reset, APB, preload and audit
#pragma once

#include "mem_model.h"
#include "model.h"

class Vmtc_top;
class VerilatedContext;

struct PreloadedFar {
  uint64_t page;
  unsigned size_class;
  uint32_t sector;
  std::vector<uint8_t> stream;
  uint32_t crc;
};

struct Plusargs {
  std::map<std::string, std::string> values;
  bool has(const std::string& key) const { return values.count(key) != 0; }
  uint64_t num(const std::string& key, uint64_t fallback) const;
  std::string str(const std::string& key, const std::string& fallback) const;
};

class Bench {
 public:
  Bench(VerilatedContext* context, const Plusargs& args);
  ~Bench();

  Vmtc_top* top;
  VerilatedContext* context;
  const Plusargs& args;
  uint64_t seed;
  Rng rng;
  HostDriver host;
  MemModel near;
  MemModel far;
  Model model;
  uint64_t cycle = 0;
  uint64_t watchdog_cycles = 20000;
  uint64_t out_of_reset = 0;  // cycles since rst_ni rose
  bool host_frozen = false;  // set while a failing test reads the error log
  bool strict_reset = false;  // check outputs in the cycle reset is asserted, before any clock edge
  bool check_bitmap = false;  // the audit also compares the allocation bitmap with the table
  // The audit leaves alone an entry that still holds damage a test placed in the table
  std::function<bool(uint64_t page, const Entry128& entry)> injected_entry;
  // Called once a cycle with the outputs and the memory models' ready signals of that cycle
  std::function<void()> on_cycle;

  void step();
  void run(uint64_t cycles);
  // Steps until done() holds; fails with what after limit cycles
  void run_until(const std::function<bool()>& done, uint64_t limit, const char* what);
  void drain(uint64_t limit = 200000);

  // Reset with the output checks of the specification
  void reset(unsigned cycles = 8);

  // APB, each access takes exactly one wait state
  uint32_t apb_read(uint32_t addr, bool expect_error = false);
  void apb_write(uint32_t addr, uint32_t data, bool expect_error = false);
  uint32_t command(unsigned op, uint64_t page = 0, uint64_t limit = 200000);

  // Preload through the memory backdoors, before start()
  void clear_table();
  void write_entry(uint64_t page, const EntryFields& fields);
  void write_raw_entry(uint64_t page, const Entry128& entry);
  Entry128 read_raw_entry(uint64_t page) const;
  uint32_t preload_near(uint64_t page, std::shared_ptr<PageBytes> content);
  PreloadedFar preload_far(uint64_t page, std::shared_ptr<PageBytes> content, bool high_compression = false);
  PreloadedFar preload_stream(uint64_t page, const std::vector<uint8_t>& stream, unsigned size_class,
                              bool correct_crc = true);
  void preload_zero(uint64_t page);

  // Layout, allocator restore and enable
  void start(bool migrate = false);
  void program_layout();
  void reserve_bitmap();
  void enable(bool on, bool migrate = false);

  // Flush the metadata cache and compare the table with the model
  void audit(bool flush = true);
  void audit_bitmap(const std::map<uint64_t, uint64_t>& frame_owner, const std::map<uint64_t, uint64_t>& sector_owner);

  std::vector<uint32_t> read_counters();
  struct LogEntry {
    unsigned code, source;
    bool quarantined;
    uint64_t page;
    uint32_t syndrome;
  };
  std::vector<LogEntry> pop_log();

  uint32_t frames_used = 0;
  uint32_t slots_used[8] = {};

 private:
  void check_reset_outputs(const char* when);
  void check_always();
  bool in_reset_ = true;
  unsigned reset_cycles_ = 0;
};

std::shared_ptr<PageBytes> random_page(Rng& rng);
