// AXI4 memory model for the near and far tiers
#pragma once

#include <deque>
#include <unordered_map>

#include "tb.h"

// Pointers into the Verilated model for one master port
struct AxiPort {
  uint8_t *awid, *awlen, *awsize, *awburst, *awvalid, *awready;
  uint64_t* awaddr;
  void *wdata, *wstrb;
  uint8_t *wlast, *wvalid, *wready;
  uint8_t *bid, *bresp, *bvalid, *bready;
  uint8_t *arid, *arlen, *arsize, *arburst, *arvalid, *arready;
  uint64_t* araddr;
  void* rdata;
  uint8_t *rid, *rresp, *rlast, *rvalid, *rready;
};

// How AWREADY and WREADY wait for each other. The default takes W beats only once their AW is in.
// kAwAfterW raises AWREADY the cycle after it has seen AWVALID together with WVALID or a held beat, with
// WREADY high. kDataFirst holds AWREADY low until every beat of the next burst is held.
enum class WritePolicy { kAwFirst, kAwAfterW, kDataFirst };

struct MemConfig {
  unsigned latency_min = 20;
  unsigned latency_max = 100;
  unsigned ready_percent = 90;  // AR, AW and W ready
  unsigned interleave_percent = 0;  // chance to switch read bursts between beats
  bool write_ready_always = false;  // AWREADY and WREADY held high, so a W beat can be taken with its AW
  WritePolicy write_policy = WritePolicy::kAwFirst;  // other policies ignore write_ready_always
};

// One injected fault. Matches every beat whose line address lies in
// [low, high) on the chosen direction; count < 0 never runs out.
struct MemFault {
  enum Kind { kSlverr, kFlip, kDelay } kind = kSlverr;
  bool on_read = true;
  bool on_write = false;
  uint64_t low = 0, high = 0;
  int count = -1;
  bool last_beat_only = false;
  unsigned flip_bit = 0;   // bit within the beat
  unsigned flip_bit2 = ~0u;  // optional second bit
  unsigned delay = 0;        // extra cycles before the B of a matching write
  int hits = 0;
};

struct MemStats {
  uint64_t reads = 0, writes = 0, read_beats = 0, write_beats = 0;
  uint64_t w_with_aw = 0;  // W beats taken in the cycle of their own AW, with no earlier write open
};

class MemModel {
 public:
  MemModel(const char* name, unsigned beat_bytes, unsigned id_bits, unsigned expect_size, AxiPort port,
           uint64_t seed);

  MemConfig config;
  bool trace = false;
  bool hold_aw = false;  // AWREADY stays low while set
  MemStats stats;
  std::vector<MemFault> faults;

  // Optional hooks
  std::function<void(uint8_t id, uint64_t addr, unsigned len)> on_ar;
  std::function<void(uint8_t id, uint64_t addr, unsigned len)> on_aw;
  std::function<void(uint8_t id, uint64_t addr, uint64_t cycle_ar)> on_first_r;
  std::function<void(uint8_t id, uint64_t addr, unsigned len)> on_last_r;
  std::function<void(uint64_t addr, unsigned resp)> on_write_done;
  // Sees every write burst once its last beat is in, after the fault list. It may set an error
  // response, and land then says whether the data is stored anyway.
  std::function<void(uint8_t id, uint64_t addr, unsigned len, const std::vector<std::vector<uint8_t>>& strobe,
                     unsigned& resp, bool& land)>
      on_write_burst;
  // Sees every read beat once, after the fault list, and may change its data or response
  std::function<void(uint8_t id, uint64_t beat_addr, bool last, std::vector<uint8_t>& data, unsigned& resp)>
      on_read_beat;

  // Backdoor, any byte range
  void poke(uint64_t addr, const uint8_t* data, size_t bytes);
  void peek(uint64_t addr, uint8_t* data, size_t bytes) const;
  void fill(uint64_t addr, uint8_t value, size_t bytes);
  void clear_memory() { memory_.clear(); }
  bool written(uint64_t addr) const { return memory_.count(addr / beat_) != 0; }

  void reset();
  void sample();
  void drive();
  bool idle() const;
  unsigned outstanding() const;
  // W beats taken ahead of their AW
  size_t held_beats() const { return held_beats_.size(); }

  uint64_t beats_since_reset = 0;

 private:
  struct Txn {
    uint8_t id;
    uint64_t addr;
    unsigned len;
    uint64_t ready_cycle;
    uint64_t ar_cycle;
    unsigned beat = 0;
    bool write;
    std::vector<std::vector<uint8_t>> data;
    std::vector<std::vector<uint8_t>> strobe;
    unsigned resp = kOkay;
    bool land = false;
  };

  struct Beat {
    std::vector<uint8_t> data, strobe;
    bool last;
  };

  unsigned latency();
  void bind_held_beats(uint64_t now);
  void complete_write(const std::shared_ptr<Txn>& txn, uint64_t now);
  void check_burst(const char* channel, uint64_t addr, unsigned len, unsigned size, unsigned burst, unsigned id);
  const MemFault* match(bool read, uint64_t beat_addr, bool last, const std::vector<uint8_t>* strobe = nullptr);
  std::vector<uint8_t>& beat_storage(uint64_t beat_index);

  std::string name_;
  unsigned beat_;
  unsigned id_bits_;
  unsigned expect_size_;
  AxiPort port_;
  Rng rng_;

  std::unordered_map<uint64_t, std::vector<uint8_t>> memory_;
  std::unordered_map<unsigned, uint64_t> read_ready_by_id_, write_ready_by_id_;
  std::deque<std::shared_ptr<Txn>> reads_;
  std::deque<std::shared_ptr<Txn>> writes_waiting_data_;
  std::deque<std::shared_ptr<Txn>> writes_waiting_b_;
  std::shared_ptr<Txn> current_read_;
  std::shared_ptr<Txn> current_b_;

  // AXI4 W beats carry no ID, so a beat taken ahead of its AW waits here and goes to the next AW in order
  std::deque<Beat> held_beats_;
  unsigned held_bursts_ = 0;
  bool aw_armed_ = false;

  // Sampled handshakes
  bool ar_fire_ = false, aw_fire_ = false, w_fire_ = false, r_fire_ = false, b_fire_ = false;
  uint8_t s_id_ = 0;
  uint64_t s_addr_ = 0;
  unsigned s_len_ = 0;
  uint8_t s_awid_ = 0;
  uint64_t s_awaddr_ = 0;
  unsigned s_awlen_ = 0;
  std::vector<uint8_t> s_wdata_, s_wstrb_;
  bool s_wlast_ = false;
};
