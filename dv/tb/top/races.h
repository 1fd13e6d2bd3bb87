// Helpers of the migration race, allocator fault and bandwidth cap tests
#pragma once

#include <set>

#include "tests.h"

// Random head and zero tail, so any LZ4 encoder lands the page in a known size class
std::shared_ptr<PageBytes> headed_page(Rng& rng, unsigned random_bytes);
int lz4_length(const PageBytes& page);

uint32_t read_counter(Bench& bench, unsigned n);
void mark_referenced(Bench& bench, uint64_t page);
void set_policy(Bench& bench, uint32_t low, uint32_t high, uint64_t sweep_start, uint32_t bw_bytes,
                uint32_t bw_burst);

// Stops the sweep and lets the jobs in flight finish
void quiesce(Bench& bench, uint64_t cycles = 8000);

// Fixed 30-cycle memories and a full-speed host, started on a preloaded layout with every frame in use
void start_frames_in_use(Bench& bench);

// The sweep on every cycle with LOW_WATERMARK 0 and a cap that never holds a job back
void open_sweep(Bench& bench, bool migrate);

// Allocator areas of the near tier
uint64_t slot_count(const Layout& layout, unsigned size_class);
uint64_t ring_address(const Layout& layout, unsigned size_class);
uint64_t bitmap_address(const Layout& layout, unsigned size_class);

// Restore with ring contents and bump pointers of the test's choosing
void start_with_rings(Bench& bench, const std::map<unsigned, std::vector<uint32_t>>& rings,
                      const std::map<unsigned, uint32_t>& bumps, bool migrate);

// Clean entries of the table after a flush, with the owner of every frame and far slot
struct TableView {
  std::map<uint64_t, EntryFields> entries;
  unsigned states[4] = {};
  unsigned far_by_class[8] = {};
  unsigned incompressible = 0;
  std::map<uint64_t, uint64_t> slot_owner[8];
};
TableView read_table(Bench& bench);

// After SAVE: ring entries, bitmap and table agree, and returns the slots no one holds
struct RingReport {
  unsigned ring_entries[8] = {};
  unsigned lost[8] = {};
  uint32_t bump[8] = {};
};
RingReport audit_allocator(Bench& bench, const TableView& table);

// Migration traffic at the memory ports, counted at the address handshake
struct PortEvent {
  uint64_t cycle;
  bool far;
  bool write;
  uint64_t addr;
  unsigned bytes;
};

struct MigrationTraffic {
  std::vector<PortEvent> events;
  void attach(Bench& bench);
};

// Compressible corpus pages, repeated to fill the count
std::vector<std::shared_ptr<PageBytes>> far_contents(unsigned count);

// Pops the error log, fails on a code outside the allowed set and counts the rest
void expect_log_codes(Bench& bench, const char* name, const std::set<unsigned>& allowed,
                      unsigned* matching = nullptr);

// Compressible corpus pages of at most longest stored bytes, after the first skip of them
std::vector<std::shared_ptr<PageBytes>> compressible_corpus(unsigned count, unsigned skip = 0,
                                                            int longest = int(kStreamMax));

// Corpus pages of one class that fit in 7 sectors
std::vector<std::shared_ptr<PageBytes>> compressible_of_class(PageClass kind, unsigned count);

// Flushes the metadata cache and reads the table
TableView flushed_table(Bench& bench);

// Flush, disable, SAVE once the jobs and prefetches have drained, then no slot may be lost
void save_and_audit(Bench& bench, const char* name);

// Pops the error log and fails on any entry
void expect_clean_log(Bench& bench, const char* name);

// Pops the error log and fails unless it holds exactly the wanted codes and pages, none quarantined
void expect_log_pages(Bench& bench, const char* name, const std::set<std::pair<unsigned, uint64_t>>& wanted);

// Full-page reads of pages 0 up to count, drained
void read_back(Bench& bench, uint64_t count);

uint32_t job_timeout(Bench& bench);
bool is_frame_read(uint8_t id);

// Demotion frame reads by page, in grant order
struct FrameReads {
  std::map<uint64_t, uint64_t> page_of_frame;
  std::vector<std::pair<uint64_t, uint64_t>> order;  // page, cycle
  std::map<uint64_t, unsigned> count;
  void attach(Bench& bench);
};

// Bursts at the memory ports, each taken in the cycle its VALID is first asserted
struct PortBurst {
  static constexpr unsigned kMigrateSource = 3;
  static constexpr unsigned kBackgroundBit = 4;
  uint64_t cycle;
  bool far, write;
  uint8_t id;
  uint64_t addr;
  unsigned bytes;
  bool migration() const { return far || (id >> 6) == kMigrateSource; }
  bool background() const { return migration() && (id & kBackgroundBit); }
  bool frame_write() const { return !far && write && (id >> 6) == kMigrateSource && ((id >> 4) & 3) == 0; }
  bool frame_read() const { return !far && !write && (id >> 6) == kMigrateSource && ((id >> 4) & 3) == 1; }
  unsigned slot() const { return id & 3; }
};

struct PortMonitor {
  std::vector<PortBurst> bursts;
  std::function<void(const PortBurst&)> on_burst;
  bool pending[4] = {};
  bool far_aw_waiting = false;

  void attach(Bench& bench);
  void channel(Bench& bench, unsigned index, bool valid, bool ready, uint8_t id, uint64_t addr, unsigned len,
               bool far, bool write);
  void sample(Bench& bench);
  uint64_t background_bytes(uint64_t from, uint64_t to = ~0ULL) const;
};

// Polls STATUS until JOBS_BUSY reads 0
void wait_jobs_idle(Bench& bench, uint64_t limit);

// After an accepted SAVE every frame and far slot is held by a page of the flushed table or sits in its ring, and
// FREE_FRAMES counts exactly the frames no page holds. Returns FREE_FRAMES.
uint32_t check_saved_allocator(Bench& bench, const char* name);
