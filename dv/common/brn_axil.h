// ============================================================================
// brn_axil.h : AXI4-Lite master with random delays
// ============================================================================

#ifndef BRN_AXIL_H
#define BRN_AXIL_H

#include <cstdint>
#include <deque>
#include <map>
#include <random>
#include <string>
#include <vector>

namespace brn {

constexpr uint8_t kRespOkay   = 0;
constexpr uint8_t kRespSlverr = 2;

struct AxilDrive {
  bool     awvalid = false;
  uint16_t awaddr  = 0;
  bool     wvalid  = false;
  uint32_t wdata   = 0;
  uint8_t  wstrb   = 0;
  bool     bready  = false;
  bool     arvalid = false;
  uint16_t araddr  = 0;
  bool     rready  = false;
};

struct AxilSeen {
  bool     awready = false;
  bool     wready  = false;
  bool     bvalid  = false;
  uint8_t  bresp   = 0;
  bool     arready = false;
  bool     rvalid  = false;
  uint32_t rdata   = 0;
  uint8_t  rresp   = 0;
};

struct AxilResult {
  bool     done        = false;
  bool     write       = false;
  uint16_t address     = 0;
  uint32_t data        = 0;
  uint8_t  resp        = 0;
  uint64_t offer_tick  = 0;  // first tick with the address valid
  uint64_t accept_tick = 0;  // address handshake
  uint64_t done_tick   = 0;  // response handshake
  uint64_t data_tick   = 0;  // data handshake of a write
};

// One read and one write outstanding; the two channels run independently.
class AxilMaster {
 public:
  explicit AxilMaster(uint64_t seed = 1) : rng_(seed) {}
  void reseed(uint64_t seed) { rng_.seed(seed); }

  void set_delays(int max_valid_delay, double ready_probability) {
    max_delay_ = max_valid_delay;
    ready_prob_ = ready_probability;
  }

  int write(uint16_t address, uint32_t data, uint8_t strobe = 0xF, bool immediate = false) {
    Request request{next_id_++, true, address, data, strobe, immediate};
    writes_.push_back(request);
    results_[request.id] = AxilResult{};
    results_[request.id].write = true;
    results_[request.id].address = address;
    return request.id;
  }

  int read(uint16_t address, bool immediate = false) {
    Request request{next_id_++, false, address, 0, 0xF, immediate};
    reads_.push_back(request);
    results_[request.id] = AxilResult{};
    results_[request.id].address = address;
    return request.id;
  }

  const AxilResult& result(int id) const { return results_.at(id); }
  bool done(int id) const { return results_.at(id).done; }
  bool idle() const { return writes_.empty() && reads_.empty() && !write_.active && !read_.active; }

  // Drops every transfer, as a reset of the slave does.
  void reset() {
    writes_.clear();
    reads_.clear();
    write_ = WriteState{};
    read_  = ReadState{};
    prev_  = AxilSeen{};
  }

  void drive(AxilDrive& pins, uint64_t tick);
  void edge(const AxilDrive& pins, const AxilSeen& seen, uint64_t tick);
  const std::vector<std::string>& errors() const { return errors_; }

 private:
  struct Request {
    int      id;
    bool     write;
    uint16_t address;
    uint32_t data;
    uint8_t  strobe;
    bool     immediate;
  };

  struct WriteState {
    bool     active   = false;
    Request  request{};
    int      aw_delay = 0;
    int      w_delay  = 0;
    bool     aw_done  = false;
    bool     w_done   = false;
  };

  struct ReadState {
    bool     active   = false;
    Request  request{};
    int      ar_delay = 0;
    bool     ar_done  = false;
  };

  int random_delay() {
    if (max_delay_ <= 0) return 0;
    std::uniform_int_distribution<int> pick(0, max_delay_);
    return pick(rng_);
  }
  bool random_ready() { return std::bernoulli_distribution(ready_prob_)(rng_); }
  void error(const std::string& text, uint64_t tick) { errors_.push_back(text + " at tick " + std::to_string(tick)); }

  std::mt19937_64 rng_;
  int             max_delay_  = 3;
  double          ready_prob_ = 0.7;
  int             next_id_    = 0;
  std::deque<Request> writes_;
  std::deque<Request> reads_;
  WriteState      write_{};
  ReadState       read_{};
  AxilSeen        prev_{};
  bool            prev_bready_ = false;
  bool            prev_rready_ = false;
  std::map<int, AxilResult> results_;
  std::vector<std::string>  errors_;
};

inline void AxilMaster::drive(AxilDrive& pins, uint64_t tick) {
  if (!write_.active && !writes_.empty()) {
    write_          = WriteState{};
    write_.active   = true;
    write_.request  = writes_.front();
    write_.aw_delay = write_.request.immediate ? 0 : random_delay();
    write_.w_delay  = write_.request.immediate ? 0 : random_delay();
    writes_.pop_front();
  }
  if (!read_.active && !reads_.empty()) {
    read_          = ReadState{};
    read_.active   = true;
    read_.request  = reads_.front();
    read_.ar_delay = read_.request.immediate ? 0 : random_delay();
    reads_.pop_front();
  }

  pins.awvalid = write_.active && !write_.aw_done && write_.aw_delay == 0;
  pins.wvalid  = write_.active && !write_.w_done && write_.w_delay == 0;
  pins.awaddr  = write_.request.address;
  pins.wdata   = write_.request.data;
  pins.wstrb   = write_.request.strobe;
  pins.bready  = write_.active && write_.aw_done && write_.w_done && random_ready();
  pins.arvalid = read_.active && !read_.ar_done && read_.ar_delay == 0;
  pins.araddr  = read_.request.address;
  pins.rready  = read_.active && read_.ar_done && random_ready();

  AxilResult& write_result = results_[write_.request.id];
  if (pins.awvalid && write_.active && write_result.offer_tick == 0) write_result.offer_tick = tick;
  AxilResult& read_result = results_[read_.request.id];
  if (pins.arvalid && read_.active && read_result.offer_tick == 0) read_result.offer_tick = tick;
}

inline void AxilMaster::edge(const AxilDrive& pins, const AxilSeen& seen, uint64_t tick) {
  // Slave protocol: a response stays valid and stable until it is taken.
  if (prev_.bvalid && !prev_bready_ && (!seen.bvalid || seen.bresp != prev_.bresp)) error("bvalid or bresp changed before bready", tick);
  if (prev_.rvalid && !prev_rready_ && (!seen.rvalid || seen.rdata != prev_.rdata || seen.rresp != prev_.rresp)) {
    error("rvalid, rdata or rresp changed before rready", tick);
  }
  if (seen.bvalid && !(write_.active && write_.aw_done && write_.w_done)) error("bvalid without a write in flight", tick);
  if (seen.rvalid && !(read_.active && read_.ar_done)) error("rvalid without a read in flight", tick);
  prev_        = seen;
  prev_bready_ = pins.bready;
  prev_rready_ = pins.rready;

  if (write_.active) {
    AxilResult& result = results_[write_.request.id];
    if (pins.awvalid && seen.awready) {
      write_.aw_done     = true;
      result.accept_tick = tick;
    }
    if (pins.wvalid && seen.wready) {
      write_.w_done    = true;
      result.data_tick = tick;
    }
    if (!write_.aw_done && write_.aw_delay > 0) --write_.aw_delay;
    if (!write_.w_done && write_.w_delay > 0) --write_.w_delay;
    if (pins.bready && seen.bvalid) {
      result.done      = true;
      result.resp      = seen.bresp;
      result.done_tick = tick;
      write_.active    = false;
    }
  }

  if (read_.active) {
    AxilResult& result = results_[read_.request.id];
    if (pins.arvalid && seen.arready) {
      read_.ar_done      = true;
      result.accept_tick = tick;
    }
    if (!read_.ar_done && read_.ar_delay > 0) --read_.ar_delay;
    if (pins.rready && seen.rvalid) {
      result.done      = true;
      result.data      = seen.rdata;
      result.resp      = seen.rresp;
      result.done_tick = tick;
      read_.active     = false;
    }
  }
}

}  // namespace brn

#endif  // BRN_AXIL_H
