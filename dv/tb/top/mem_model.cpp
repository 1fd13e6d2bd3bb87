#include "mem_model.h"

MemModel::MemModel(const char* name, unsigned beat_bytes, unsigned id_bits, unsigned expect_size, AxiPort port,
                   uint64_t seed)
    : name_(name), beat_(beat_bytes), id_bits_(id_bits), expect_size_(expect_size), port_(port), rng_(seed) {
  s_wdata_.resize(beat_);
  s_wstrb_.resize(beat_);
}

std::vector<uint8_t>& MemModel::beat_storage(uint64_t beat_index) {
  auto found = memory_.find(beat_index);
  if (found != memory_.end()) return found->second;
  std::vector<uint8_t> fresh(beat_);
  for (unsigned i = 0; i < beat_; i++) fresh[i] = garbage_byte(beat_index * beat_ + i);
  return memory_.emplace(beat_index, std::move(fresh)).first->second;
}

void MemModel::poke(uint64_t addr, const uint8_t* data, size_t bytes) {
  while (bytes >= beat_ && addr % beat_ == 0) {
    memcpy(beat_storage(addr / beat_).data(), data, beat_);
    addr += beat_;
    data += beat_;
    bytes -= beat_;
  }
  for (size_t i = 0; i < bytes; i++) {
    uint64_t a = addr + i;
    beat_storage(a / beat_)[a % beat_] = data[i];
  }
}

void MemModel::fill(uint64_t addr, uint8_t value, size_t bytes) {
  while (bytes >= beat_ && addr % beat_ == 0) {
    memset(beat_storage(addr / beat_).data(), value, beat_);
    addr += beat_;
    bytes -= beat_;
  }
  for (size_t i = 0; i < bytes; i++) {
    uint64_t a = addr + i;
    beat_storage(a / beat_)[a % beat_] = value;
  }
}

void MemModel::peek(uint64_t addr, uint8_t* data, size_t bytes) const {
  for (size_t i = 0; i < bytes; i++) {
    uint64_t a = addr + i;
    auto found = memory_.find(a / beat_);
    data[i] = found == memory_.end() ? garbage_byte(a) : found->second[a % beat_];
  }
}

unsigned MemModel::latency() {
  if (config.latency_max <= config.latency_min) return config.latency_min;
  return rng_.range(config.latency_min, config.latency_max);
}

void MemModel::check_burst(const char* channel, uint64_t addr, unsigned len, unsigned size, unsigned burst,
                           unsigned id) {
  TB_CHECK(burst == kIncr, "%s %s: burst type %u, only INCR is allowed", name_.c_str(), channel, burst);
  TB_CHECK(size == expect_size_, "%s %s: size %u, expected %u", name_.c_str(), channel, size, expect_size_);
  TB_CHECK(addr % beat_ == 0, "%s %s: address %#llx not aligned to a beat", name_.c_str(), channel,
           (unsigned long long)addr);
  TB_CHECK((addr & 4095) + uint64_t(len + 1) * beat_ <= 4096, "%s %s: burst at %#llx len %u crosses 4 KiB",
           name_.c_str(), channel, (unsigned long long)addr, len);
  TB_CHECK(id < (1u << id_bits_), "%s %s: id %u out of range", name_.c_str(), channel, id);
}

const MemFault* MemModel::match(bool read, uint64_t beat_addr, bool last, const std::vector<uint8_t>* strobe) {
  for (auto& fault : faults) {
    if (fault.count == 0) continue;
    if (read ? !fault.on_read : !fault.on_write) continue;
    if (beat_addr + beat_ <= fault.low || beat_addr >= fault.high) continue;
    if (strobe) {
      bool touched = false;
      for (unsigned i = 0; i < beat_; i++)
        touched |= (*strobe)[i] && beat_addr + i >= fault.low && beat_addr + i < fault.high;
      if (!touched) continue;
    }
    if (fault.last_beat_only && !last) continue;
    if (fault.count > 0) fault.count--;
    fault.hits++;
    return &fault;
  }
  return nullptr;
}

void MemModel::reset() {
  reads_.clear();
  writes_waiting_data_.clear();
  writes_waiting_b_.clear();
  current_read_.reset();
  current_b_.reset();
  held_beats_.clear();
  held_bursts_ = 0;
  aw_armed_ = false;
  read_ready_by_id_.clear();
  write_ready_by_id_.clear();
  ar_fire_ = aw_fire_ = w_fire_ = r_fire_ = b_fire_ = false;
  *port_.arready = *port_.awready = *port_.wready = 0;
  *port_.rvalid = *port_.bvalid = 0;
}

bool MemModel::idle() const {
  return reads_.empty() && writes_waiting_data_.empty() && writes_waiting_b_.empty() && held_beats_.empty();
}

unsigned MemModel::outstanding() const {
  return unsigned(reads_.size() + writes_waiting_data_.size() + writes_waiting_b_.size());
}

// Hands held W beats to the open AWs, oldest first
void MemModel::bind_held_beats(uint64_t now) {
  while (!held_beats_.empty() && !writes_waiting_data_.empty()) {
    auto txn = writes_waiting_data_.front();
    Beat& beat = held_beats_.front();
    txn->data.push_back(std::move(beat.data));
    txn->strobe.push_back(std::move(beat.strobe));
    bool last = beat.last;
    held_beats_.pop_front();
    held_bursts_ -= last;
    bool last_expected = txn->data.size() == txn->len + 1;
    TB_CHECK(last == last_expected, "%s W: WLAST %d on beat %zu of a %u-beat burst", name_.c_str(), last,
             txn->data.size(), txn->len + 1);
    if (last) complete_write(txn, now);
  }
}

void MemModel::complete_write(const std::shared_ptr<Txn>& txn, uint64_t now) {
  writes_waiting_data_.pop_front();
  uint64_t ready = now + latency();
  for (unsigned b = 0; b <= txn->len; b++) {
    const MemFault* fault = match(false, txn->addr + uint64_t(b) * beat_, b == txn->len, &txn->strobe[b]);
    if (!fault) continue;
    if (fault->kind == MemFault::kDelay)
      ready += fault->delay;
    else
      txn->resp = kSlverr;
  }
  if (on_write_burst) on_write_burst(txn->id, txn->addr, txn->len, txn->strobe, txn->resp, txn->land);
  uint64_t& last = write_ready_by_id_[txn->id];
  txn->ready_cycle = std::max(ready, last);
  last = txn->ready_cycle;
  writes_waiting_b_.push_back(txn);
}

void MemModel::sample() {
  ar_fire_ = *port_.arvalid && *port_.arready;
  aw_fire_ = *port_.awvalid && *port_.awready;
  w_fire_ = *port_.wvalid && *port_.wready;
  r_fire_ = *port_.rvalid && *port_.rready;
  b_fire_ = *port_.bvalid && *port_.bready;
  if (ar_fire_) {
    s_id_ = *port_.arid;
    s_addr_ = *port_.araddr;
    s_len_ = *port_.arlen;
    check_burst("AR", s_addr_, s_len_, *port_.arsize, *port_.arburst, s_id_);
  }
  if (aw_fire_)
    aw_armed_ = false;
  else if (*port_.awvalid && (*port_.wvalid || !held_beats_.empty()))
    aw_armed_ = true;
  if (aw_fire_) {
    s_awid_ = *port_.awid;
    s_awaddr_ = *port_.awaddr;
    s_awlen_ = *port_.awlen;
    check_burst("AW", s_awaddr_, s_awlen_, *port_.awsize, *port_.awburst, s_awid_);
  }
  if (w_fire_) {
    memcpy(s_wdata_.data(), port_.wdata, beat_);
    uint64_t strobe = 0;
    memcpy(&strobe, port_.wstrb, beat_ / 8);
    for (unsigned i = 0; i < beat_; i++) s_wstrb_[i] = (strobe >> i) & 1;
    s_wlast_ = *port_.wlast;
  }
}

void MemModel::drive() {
  uint64_t now = tb_cycle();

  // Completed beats
  if (r_fire_) {
    auto& txn = *current_read_;
    if (txn.beat == 0 && on_first_r) on_first_r(txn.id, txn.addr, txn.ar_cycle);
    stats.read_beats++;
    beats_since_reset++;
    if (txn.beat == txn.len) {
      if (on_last_r) on_last_r(txn.id, txn.addr, txn.len);
      for (auto it = reads_.begin(); it != reads_.end(); ++it)
        if (it->get() == &txn) {
          reads_.erase(it);
          break;
        }
      current_read_.reset();
    } else {
      txn.beat++;
    }
  }
  if (b_fire_) {
    for (auto it = writes_waiting_b_.begin(); it != writes_waiting_b_.end(); ++it)
      if (*it == current_b_) {
        writes_waiting_b_.erase(it);
        break;
      }
    if (on_write_done) on_write_done(current_b_->addr, current_b_->resp);
    current_b_.reset();
  }

  // New requests
  if (ar_fire_) {
    auto txn = std::make_shared<Txn>();
    txn->id = s_id_;
    txn->addr = s_addr_;
    txn->len = s_len_;
    txn->write = false;
    txn->ar_cycle = now;
    uint64_t ready = now + latency();
    uint64_t& last = read_ready_by_id_[s_id_];
    txn->ready_cycle = std::max(ready, last);
    last = txn->ready_cycle;
    reads_.push_back(txn);
    stats.reads++;
    if (trace)
      tb_note("%llu %s AR id %#x addr %#llx len %u", (unsigned long long)now, name_.c_str(), s_id_,
              (unsigned long long)s_addr_, s_len_);
    if (on_ar) on_ar(s_id_, s_addr_, s_len_);
  }
  if (aw_fire_) {
    auto txn = std::make_shared<Txn>();
    txn->id = s_awid_;
    txn->addr = s_awaddr_;
    txn->len = s_awlen_;
    txn->write = true;
    txn->ar_cycle = now;
    writes_waiting_data_.push_back(txn);
    stats.writes++;
    if (trace)
      tb_note("%llu %s AW id %#x addr %#llx len %u", (unsigned long long)now, name_.c_str(), s_awid_,
              (unsigned long long)s_awaddr_, s_awlen_);
    if (on_aw) on_aw(s_awid_, s_awaddr_, s_awlen_);
  }
  if (w_fire_) {
    if (aw_fire_ && writes_waiting_data_.size() == 1 && held_beats_.empty()) stats.w_with_aw++;
    held_beats_.push_back(Beat{s_wdata_, s_wstrb_, s_wlast_});
    held_bursts_ += s_wlast_;
    stats.write_beats++;
    beats_since_reset++;
  }
  bind_held_beats(now);

  // Ready signals
  *port_.arready = rng_.chance(config.ready_percent);
  if (config.write_policy == WritePolicy::kAwAfterW) {
    *port_.awready = aw_armed_ && !hold_aw;
    *port_.wready = 1;
  } else if (config.write_policy == WritePolicy::kDataFirst) {
    *port_.awready = held_bursts_ > 0 && rng_.chance(config.ready_percent) && !hold_aw;
    *port_.wready = rng_.chance(config.ready_percent);
  } else if (config.write_ready_always) {
    *port_.awready = !hold_aw;
    *port_.wready = 1;
  } else {
    *port_.awready = rng_.chance(config.ready_percent) && !hold_aw;
    *port_.wready = rng_.chance(config.ready_percent) && !writes_waiting_data_.empty();
  }

  // Read data: keep a beat that was not taken, otherwise pick a burst
  if (!(*port_.rvalid && !r_fire_)) {
    *port_.rvalid = 0;
    bool switch_burst = current_read_ && config.interleave_percent && rng_.chance(config.interleave_percent);
    if (!current_read_ || switch_burst) {
      std::vector<std::shared_ptr<Txn>> eligible;
      std::vector<unsigned> seen;
      for (auto& txn : reads_) {
        bool first_of_id = true;
        for (unsigned id : seen)
          if (id == txn->id) first_of_id = false;
        if (!first_of_id) continue;
        seen.push_back(txn->id);
        if (txn->ready_cycle <= now) eligible.push_back(txn);
      }
      if (!eligible.empty()) current_read_ = eligible[rng_.below(unsigned(eligible.size()))];
    }
    if (current_read_) {
      auto& txn = *current_read_;
      uint64_t beat_addr = txn.addr + uint64_t(txn.beat) * beat_;
      std::vector<uint8_t> data(beat_);
      peek(beat_addr, data.data(), beat_);
      unsigned resp = kOkay;
      if (const MemFault* fault = match(true, beat_addr, txn.beat == txn.len)) {
        if (fault->kind == MemFault::kSlverr) {
          resp = kSlverr;
        } else if (fault->kind == MemFault::kFlip) {
          data[fault->flip_bit / 8] ^= uint8_t(1u << (fault->flip_bit % 8));
          if (fault->flip_bit2 < beat_ * 8) data[fault->flip_bit2 / 8] ^= uint8_t(1u << (fault->flip_bit2 % 8));
        }
      }
      if (on_read_beat) on_read_beat(txn.id, beat_addr, txn.beat == txn.len, data, resp);
      memcpy(port_.rdata, data.data(), beat_);
      *port_.rid = txn.id;
      *port_.rresp = uint8_t(resp);
      *port_.rlast = txn.beat == txn.len;
      *port_.rvalid = 1;
    }
  }

  // Write responses
  if (!(*port_.bvalid && !b_fire_)) {
    *port_.bvalid = 0;
    std::vector<std::shared_ptr<Txn>> eligible;
    std::vector<unsigned> seen;
    for (auto& txn : writes_waiting_b_) {
      bool first_of_id = true;
      for (unsigned id : seen)
        if (id == txn->id) first_of_id = false;
      if (!first_of_id) continue;
      seen.push_back(txn->id);
      if (txn->ready_cycle <= now) eligible.push_back(txn);
    }
    if (!eligible.empty()) {
      current_b_ = eligible[rng_.below(unsigned(eligible.size()))];
      auto& txn = *current_b_;
      if (txn.resp == kOkay || txn.land) {
        for (unsigned b = 0; b <= txn.len; b++) {
          uint64_t beat_addr = txn.addr + uint64_t(b) * beat_;
          auto& stored = beat_storage(beat_addr / beat_);
          for (unsigned i = 0; i < beat_; i++)
            if (txn.strobe[b][i]) stored[i] = txn.data[b][i];
        }
      }
      *port_.bid = txn.id;
      *port_.bresp = uint8_t(txn.resp);
      *port_.bvalid = 1;
    }
  }
}
