// ============================================================================
// sys_bench.h : clocking, bus master and model comparison for brn_sys
// ============================================================================

#ifndef BRN_SYS_BENCH_H
#define BRN_SYS_BENCH_H

#include <cstdint>
#include <deque>
#include <functional>
#include <memory>
#include <random>
#include <set>
#include <string>
#include <vector>

#include "Vbrn_sys.h"
#include "sys_model.h"
#include "test_runner.h"
#include "verilated.h"
#include "verilated_vpi.h"

namespace sysbench {

using sysmodel::Inputs;
using sysmodel::Outputs;
using sysmodel::Record;

// ---- Port access ------------------------------------------------------------------

inline Record unpack_record(const VlWide<7>& word, uint16_t mask) {
  Record rec;
  rec.number = word[0];
  rec.start_mtime = (uint64_t{word[2]} << 32) | word[1];
  rec.start_tick = word[3];
  rec.length_sec = word[4];
  rec.length_ticks = word[5];
  rec.version = word[6] & 0xFFFF;
  rec.source = (word[6] >> 16) & 3;
  rec.safe = (word[6] >> 18) & 1;
  rec.mask_changed = (word[6] >> 19) & 1;
  rec.mask = mask;
  return rec;
}

inline Outputs read_outputs(const Vbrn_sys& dut) {
  Outputs out;
  out.awready = dut.s_axil_awready;
  out.wready = dut.s_axil_wready;
  out.bvalid = dut.s_axil_bvalid;
  out.bresp = dut.s_axil_bresp;
  out.arready = dut.s_axil_arready;
  out.rvalid = dut.s_axil_rvalid;
  out.rdata = dut.s_axil_rdata;
  out.rresp = dut.s_axil_rresp;
  out.local_tick = dut.local_tick;
  out.mission_time = dut.mission_time;
  out.second_tick = dut.second_tick;
  out.cur_parity = dut.cur_parity;
  out.cur_bank = dut.cur_bank;
  out.processing_en = dut.processing_en;
  out.boundary_pulse = dut.boundary_pulse;
  out.bank_usable = dut.bank_usable;
  out.chan_active = dut.chan_active;
  out.log_en = dut.log_en;
  out.activate_ready = dut.activate_ready;
  out.reboot_req = dut.reboot_req;
  out.spi_div = dut.spi_div;
  out.flash_timeout = dut.flash_timeout;
  out.hdr = unpack_record(dut.hdr_record, dut.hdr_chan_mask);
  out.rail_en_req = dut.rail_en_req;
  out.chan_en_req = dut.chan_en_req;
  for (int r = 0; r < 4; ++r) {
    out.rail_delta[r] = (dut.rail_delta >> (12 * r)) & 0xFFF;
    out.rail_on_step[r] = (dut.rail_on_step >> (12 * r)) & 0xFFF;
    out.rail_chmask[r] = (dut.rail_chmask >> (16 * r)) & 0xFFFF;
  }
  for (int c = 0; c < 16; ++c) {
    const int bit = 12 * c;
    uint64_t pair = dut.chan_step[bit / 32];
    if (bit / 32 + 1 < 6) pair |= uint64_t{dut.chan_step[bit / 32 + 1]} << 32;
    out.chan_step[c] = (pair >> (bit % 32)) & 0xFFF;
  }
  out.rail_tol = dut.rail_tol;
  out.rail_holdoff_ms = dut.rail_holdoff_ms;
  out.rail_settle = dut.rail_settle;
  out.rail_mask_time = dut.rail_mask_time;
  out.rail_window = dut.rail_window;
  out.rail_base_shift = dut.rail_base_shift;
  out.cmd_clear_valid = dut.cmd_clear_valid;
  out.cmd_notice_valid = dut.cmd_notice_valid;
  out.cmd_rail = dut.cmd_rail;
  out.cmd_value = dut.cmd_value;
  out.m_log_valid = dut.m_log_valid;
  out.m_log_data = dut.m_log_data;
  out.irq = dut.irq;
  out.scrub_period = dut.scrub_period;
  out.upl_cmd_valid = dut.upl_cmd_valid;
  out.upl_cmd_op = dut.upl_cmd_op;
  out.upl_cmd_value = dut.upl_cmd_value;
  out.pb_req_valid = dut.pb_req_valid;
  out.pb_req_we = dut.pb_req_we;
  out.pb_req_addr = dut.pb_req_addr;
  out.pb_req_wdata = dut.pb_req_wdata;
  out.raw_en = dut.raw_en;
  out.raw_rate = dut.raw_rate;
  out.raw_burst = dut.raw_burst;
  out.bank_records = dut.bank_records;
  out.hk_due = dut.hk_due;
  for (int word = 0; word < sysmodel::kHkWords; ++word) out.hk_data[word] = dut.hk_data[word];
  return out;
}

inline void write_inputs(Vbrn_sys& dut, const Inputs& in) {
  dut.pps = in.pps;
  dut.init_done = in.init_done;
  dut.s_axil_awvalid = in.awvalid;
  dut.s_axil_awaddr = in.awaddr & 0xFFF;
  dut.s_axil_wvalid = in.wvalid;
  dut.s_axil_wdata = in.wdata;
  dut.s_axil_wstrb = in.wstrb;
  dut.s_axil_bready = in.bready;
  dut.s_axil_arvalid = in.arvalid;
  dut.s_axil_araddr = in.araddr & 0xFFF;
  dut.s_axil_rready = in.rready;
  dut.rec_wr_valid = in.rec_wr_valid;
  dut.rec_wr_bank = in.rec_wr_bank;
  dut.rec_wr_source = in.rec_wr_source;
  dut.rec_wr_version = in.rec_wr_version;
  dut.rec_wr_intact = in.rec_wr_intact;
  dut.rec_wr_bad = in.rec_wr_bad;
  dut.activate_valid = in.activate_valid;
  dut.activate_bank = in.activate_bank;
  dut.activate_safe = in.activate_safe;
  dut.swap_set_valid = in.swap_set_valid;
  dut.swap_clear_valid = in.swap_clear_valid;
  dut.cfg_busy = in.cfg_busy;
  dut.boot_status = in.boot_status;
  dut.boot_done_pulse = in.boot_done_pulse;
  dut.half_free = in.half_free;
  dut.classifier_paused = in.classifier_paused;
  dut.weight_ue_pulse = in.weight_ue_pulse;
  dut.hist_sent_pulse = in.hist_sent_pulse;
  dut.hdr_parity = in.hdr_parity;
  dut.scrub_status = in.scrub_status;
  dut.latchup_mask = in.latchup_mask;
  dut.rail_status = in.rail_status;
  dut.rail_dead_pulse = in.rail_dead_pulse;
  dut.m_log_ready = in.m_log_ready;
  dut.log_drop_pulse = in.log_drop_pulse;
  dut.gate_request = in.gate_request;
  dut.sram_select = in.sram_select;
  for (int kind = 0; kind < 11; ++kind) dut.mem_err_counts[kind] = in.mem_err_counts[kind];
  dut.scrub_pass_ticks = in.scrub_pass_ticks;
  dut.scrub_passes = in.scrub_passes;
  dut.scrub_slow_pulse = in.scrub_slow_pulse;
  dut.upl_cmd_accept = in.upl_cmd_accept;
  dut.pb_req_ready = in.pb_req_ready;
  dut.pb_rsp_valid = in.pb_rsp_valid;
  dut.pb_rsp_data = in.pb_rsp_data;
  dut.upload_status = in.upload_status;
  dut.flash_crc = in.flash_crc;
  dut.upload_busy = in.upload_busy;
  dut.upload_done_pulse = in.upload_done_pulse;
  dut.raw_cnt_valid = in.raw_cnt_valid;
  dut.raw_cnt_sent = in.raw_cnt_sent;
  dut.hk_skip_pulse = in.hk_skip_pulse;
  dut.queue_high_water = in.queue_high_water;
  dut.slot_high_water = in.slot_high_water;
  uint64_t current = 0, baseline = 0;
  for (int r = 0; r < 4; ++r) {
    current |= uint64_t{in.rail_current[r] & 0xFFFu} << (12 * r);
    baseline |= uint64_t{in.rail_baseline[r] & 0xFFFu} << (12 * r);
  }
  dut.rail_current = current;
  dut.rail_baseline = baseline;
  dut.rail_trips = in.rail_trips;
}

// ---- Page buffer stand-in ---------------------------------------------------------------

// Takes page-buffer requests with a random ready and answers reads after a
// random latency, as the configuration engine would.
class PageBuffer {
 public:
  double ready_rate = 1.0;
  int max_latency = 4;
  int lose_reads = 0;  // taken reads whose answer never comes
  std::array<uint32_t, 64> words{};
  uint64_t writes = 0, reads = 0;

  void drive(Inputs& in, uint64_t tick) {
    in.pb_req_ready = std::uniform_real_distribution<double>(0.0, 1.0)(brn::rng()) < ready_rate;
    in.pb_rsp_valid = !answers_.empty() && answers_.front().first <= tick;
    in.pb_rsp_data = in.pb_rsp_valid ? answers_.front().second : brn::rng()();
  }

  void observe(const Inputs& in, const Outputs& got, uint64_t tick) {
    if (in.pb_rsp_valid) answers_.pop_front();
    if (!got.pb_req_valid || !in.pb_req_ready) return;
    if (got.pb_req_we) {
      words[got.pb_req_addr] = got.pb_req_wdata;
      ++writes;
    } else {
      ++reads;
      if (lose_reads > 0) {
        --lose_reads;
        return;
      }
      const uint64_t latency = 1 + brn::rng()() % static_cast<uint64_t>(max_latency);
      const uint64_t due = std::max(tick + latency, answers_.empty() ? 0 : answers_.back().first + 1);
      answers_.emplace_back(due, words[got.pb_req_addr]);
    }
  }

  void clear() { answers_.clear(); }

 private:
  std::deque<std::pair<uint64_t, uint32_t>> answers_;
};

// ---- Bus transfers -------------------------------------------------------------------

struct BusOp {
  bool write = false;
  uint32_t addr = 0;
  uint32_t data = 0;
  uint8_t strb = 0xF;
  int addr_delay = 0;  // ticks before AW or AR is presented
  int data_delay = 0;  // ticks before W is presented
  // results
  bool addr_done = false;
  bool data_done = false;
  bool done = false;
  uint8_t resp = 0xFF;
  uint32_t rdata = 0;
  uint64_t addr_tick = 0;
  uint64_t data_tick = 0;
  uint64_t done_tick = 0;
  // Tick in which the slave executes the access
  uint64_t exec_tick() const { return (write ? std::max(addr_tick, data_tick) : addr_tick) + 1; }
};
using BusOpPtr = std::shared_ptr<BusOp>;

// ---- Public variables ------------------------------------------------------------

// A variable reached through VPI, for upsets and state preloads
struct PublicVar {
  std::string scope;
  std::string name;
  vpiHandle handle = nullptr;
  int width = 0;
};

inline std::vector<uint32_t> get_words(const PublicVar& var) {
  std::vector<uint32_t> words((var.width + 31) / 32, 0);
  s_vpi_value value;
  value.format = vpiVectorVal;
  vpi_get_value(var.handle, &value);
  for (size_t index = 0; index < words.size(); ++index) words[index] = value.value.vector[index].aval;
  return words;
}

inline void put_words(const PublicVar& var, const std::vector<uint32_t>& words) {
  std::vector<s_vpi_vecval> vector(words.size());
  for (size_t index = 0; index < words.size(); ++index) {
    vector[index].aval = words[index];
    vector[index].bval = 0;
  }
  s_vpi_value value;
  value.format = vpiVectorVal;
  value.value.vector = vector.data();
  vpi_put_value(var.handle, &value, nullptr, vpiNoDelay);
}

inline void flip_bit(const PublicVar& var, int bit) {
  std::vector<uint32_t> words = get_words(var);
  words[bit / 32] ^= 1u << (bit % 32);
  put_words(var, words);
}

inline void write_value(const PublicVar& var, uint64_t value) {
  std::vector<uint32_t> words((var.width + 31) / 32, 0);
  words[0] = static_cast<uint32_t>(value);
  if (words.size() > 1) words[1] = static_cast<uint32_t>(value >> 32);
  put_words(var, words);
}

// Every public variable below a scope, depth first. Generate blocks are
// reached as internal scopes, which also list the module instances again.
inline void collect_vars(vpiHandle scope, std::vector<PublicVar>& found, std::set<std::string>& visited) {
  const std::string scope_name = vpi_get_str(vpiFullName, scope);
  if (!visited.insert(scope_name).second) return;
  for (int type : {vpiReg, vpiNet}) {
    vpiHandle vars = vpi_iterate(type, scope);
    if (!vars) continue;
    while (vpiHandle handle = vpi_scan(vars)) {
      PublicVar var;
      var.scope = scope_name;
      var.name = vpi_get_str(vpiName, handle);
      var.handle = handle;
      var.width = vpi_get(vpiSize, handle);
      found.push_back(var);
    }
  }
  for (int type : {vpiModule, vpiInternalScope}) {
    vpiHandle children = vpi_iterate(type, scope);
    if (!children) continue;
    while (vpiHandle child = vpi_scan(children)) collect_vars(child, found, visited);
  }
}

// ---- Bench ----------------------------------------------------------------------------

class Bench {
 public:
  explicit Bench(uint64_t budget = 2000000)
      : context_(brn::make_context()), dut_(new Vbrn_sys(context_.get())), watchdog_(budget) {}
  ~Bench() {
    dut_->final();
    brn::write_coverage(*context_);
  }

  Vbrn_sys& dut() { return *dut_; }
  sysmodel::SysModel& model() { return model_; }
  Inputs& in() { return in_; }
  const Outputs& last() const { return last_; }
  uint64_t tick() const { return tick_; }

  // Model comparison can be switched off for long runs
  bool check_model = true;
  // Bus behaviour
  int max_addr_delay = 0;
  int max_data_delay = 0;
  double bready_rate = 1.0;
  double rready_rate = 1.0;
  // Called before each tick to set the environment inputs
  std::function<void(Bench&)> stimulus;
  PageBuffer page_buffer;

  // Called after each tick's outputs are read, before the clock edge
  std::function<void(Bench&, const Outputs&)> monitor;
  // Called after the rising edge of each tick
  std::function<void(Bench&)> after_edge;

  // Holds rst_n low for the given ticks; init_done rises init_delay ticks after release
  void reset(int ticks = 4, int init_delay = 8) {
    writes_.clear();
    reads_.clear();
    in_.awvalid = in_.wvalid = in_.arvalid = false;
    for (int index = 0; index < ticks; ++index) {
      write_inputs(*dut_, in_);
      dut_->rst_n = 0;
      dut_->clk = 0;
      dut_->eval();
      if (index > 0) check_reset_outputs();
      dut_->clk = 1;
      dut_->eval();
      watchdog_.tick();
    }
    model_.reset();
    page_buffer.clear();
    tick_ = 0;
    init_at_ = init_delay;
  }

  void step() {
    if (stimulus) stimulus(*this);
    drive_bus();
    page_buffer.drive(in_, tick_);
    in_.init_done = tick_ >= init_at_;
    write_inputs(*dut_, in_);
    dut_->rst_n = 1;
    dut_->clk = 0;
    dut_->eval();
    const Outputs got = read_outputs(*dut_);
    page_buffer.observe(in_, got, tick_);
    if (check_model) compare(model_.outputs(in_), got);
    if (monitor) monitor(*this, got);
    observe_bus(got);
    last_ = got;
    dut_->clk = 1;
    dut_->eval();
    if (after_edge) after_edge(*this);
    if (check_model) model_.step(in_);
    ++tick_;
    watchdog_.tick();
  }

  void run(uint64_t ticks) {
    for (uint64_t index = 0; index < ticks; ++index) step();
  }

  // Evaluates only the low clock phase
  void eval_low() {
    dut_->clk = 0;
    dut_->eval();
  }

  // ---- Bus helpers ----

  BusOpPtr queue_write(uint32_t addr, uint32_t data, uint8_t strb = 0xF) {
    auto op = std::make_shared<BusOp>();
    op->write = true;
    op->addr = addr;
    op->data = data;
    op->strb = strb;
    op->addr_delay = random_delay(max_addr_delay);
    op->data_delay = random_delay(max_data_delay);
    writes_.push_back(op);
    return op;
  }

  BusOpPtr queue_read(uint32_t addr) {
    auto op = std::make_shared<BusOp>();
    op->addr = addr;
    op->addr_delay = random_delay(max_addr_delay);
    reads_.push_back(op);
    return op;
  }

  void wait(const BusOpPtr& op, uint64_t limit = 10000) {
    for (uint64_t index = 0; index < limit && !op->done; ++index) step();
    if (!op->done) FAIL_CHECK("bus transfer to 0x" << std::hex << op->addr << " never completed");
  }

  uint8_t write(uint32_t addr, uint32_t data, uint8_t strb = 0xF) {
    auto op = queue_write(addr, data, strb);
    wait(op);
    return op->resp;
  }

  uint32_t read(uint32_t addr, uint8_t* resp = nullptr) {
    auto op = queue_read(addr);
    wait(op);
    if (resp) *resp = op->resp;
    return op->rdata;
  }

  bool bus_idle() const { return writes_.empty() && reads_.empty(); }

  void drain(uint64_t limit = 100000) {
    for (uint64_t index = 0; index < limit && !bus_idle(); ++index) step();
    if (!bus_idle()) FAIL_CHECK("bus transfers did not drain");
  }

  // ---- Public variables ----

  const std::vector<PublicVar>& public_vars() {
    if (public_vars_.empty()) {
      std::set<std::string> visited;
      vpiHandle tops = vpi_iterate(vpiModule, nullptr);
      if (tops) {
        while (vpiHandle top = vpi_scan(tops)) collect_vars(top, public_vars_, visited);
      }
    }
    return public_vars_;
  }

  // The three copies of every triplicated register
  std::vector<PublicVar> tmr_copies() {
    std::vector<PublicVar> copies;
    for (const PublicVar& var : public_vars())
      if (var.name == "copy_a_reg" || var.name == "copy_b_reg" || var.name == "copy_c_reg") copies.push_back(var);
    return copies;
  }

  // Writes a public variable found by scope suffix and name
  bool preload_var(const std::string& scope_suffix, const std::string& name, uint64_t value) {
    for (const PublicVar& var : public_vars()) {
      if (var.name != name || var.scope.size() < scope_suffix.size() ||
          var.scope.compare(var.scope.size() - scope_suffix.size(), scope_suffix.size(), scope_suffix) != 0)
        continue;
      write_value(var, value);
      return true;
    }
    return false;
  }

  uint64_t mismatches() const { return mismatches_; }

 private:
  int random_delay(int max) {
    if (max <= 0) return 0;
    return static_cast<int>(brn::rng()() % static_cast<uint64_t>(max + 1));
  }

  bool chance(double rate) {
    if (rate >= 1.0) return true;
    return std::uniform_real_distribution<double>(0.0, 1.0)(brn::rng()) < rate;
  }

  void check_reset_outputs() {
    const Outputs got = read_outputs(*dut_);
    bool quiet = !got.awready && !got.wready && !got.arready && !got.bvalid && !got.rvalid &&
                 !got.irq && !got.m_log_valid && !got.reboot_req && !got.activate_ready &&
                 !got.cmd_clear_valid && !got.cmd_notice_valid && got.rail_en_req == 0 &&
                 got.chan_en_req == 0;
    brn::note_check();
    if (!quiet) FAIL_CHECK("a port is active during reset");
  }

  void drive_bus() {
    in_.awvalid = in_.wvalid = in_.arvalid = false;
    if (!writes_.empty()) {
      BusOp& op = *writes_.front();
      if (!op.addr_done) {
        if (op.addr_delay > 0) {
          --op.addr_delay;
        } else {
          in_.awvalid = true;
          in_.awaddr = op.addr;
        }
      }
      if (!op.data_done) {
        if (op.data_delay > 0) {
          --op.data_delay;
        } else {
          in_.wvalid = true;
          in_.wdata = op.data;
          in_.wstrb = op.strb;
        }
      }
    }
    if (!reads_.empty()) {
      BusOp& op = *reads_.front();
      if (!op.addr_done) {
        if (op.addr_delay > 0) {
          --op.addr_delay;
        } else {
          in_.arvalid = true;
          in_.araddr = op.addr;
        }
      }
    }
    in_.bready = chance(bready_rate);
    in_.rready = chance(rready_rate);
  }

  void observe_bus(const Outputs& got) {
    if (!writes_.empty()) {
      BusOp& op = *writes_.front();
      if (in_.awvalid && got.awready) {
        op.addr_done = true;
        op.addr_tick = tick_;
      }
      if (in_.wvalid && got.wready) {
        op.data_done = true;
        op.data_tick = tick_;
      }
      if (got.bvalid && in_.bready) {
        op.done = true;
        op.resp = got.bresp;
        op.done_tick = tick_;
        writes_.pop_front();
      }
    }
    if (!reads_.empty()) {
      BusOp& op = *reads_.front();
      if (in_.arvalid && got.arready) {
        op.addr_done = true;
        op.addr_tick = tick_;
      }
      if (got.rvalid && in_.rready) {
        op.done = true;
        op.resp = got.rresp;
        op.rdata = got.rdata;
        op.done_tick = tick_;
        reads_.pop_front();
      }
    }
  }

  template <typename T>
  void expect_same(const char* name, const T& want, const T& got) {
    if (want == got) return;
    ++mismatches_;
    if (mismatches_ <= 8) {
      FAIL_CHECK("tick " << tick_ << ": " << name << " model " << uint64_t(want) << " dut " << uint64_t(got));
    }
  }

  void compare(const Outputs& want, const Outputs& got) {
    brn::note_check();
    expect_same("awready", want.awready, got.awready);
    expect_same("wready", want.wready, got.wready);
    expect_same("bvalid", want.bvalid, got.bvalid);
    if (want.bvalid) expect_same("bresp", want.bresp, got.bresp);
    expect_same("arready", want.arready, got.arready);
    expect_same("rvalid", want.rvalid, got.rvalid);
    if (want.rvalid) {
      expect_same("rresp", want.rresp, got.rresp);
      expect_same("rdata", want.rdata, got.rdata);
    }
    expect_same("local_tick", want.local_tick, got.local_tick);
    expect_same("mission_time", want.mission_time, got.mission_time);
    expect_same("second_tick", want.second_tick, got.second_tick);
    expect_same("cur_parity", want.cur_parity, got.cur_parity);
    expect_same("cur_bank", want.cur_bank, got.cur_bank);
    expect_same("processing_en", want.processing_en, got.processing_en);
    expect_same("boundary_pulse", want.boundary_pulse, got.boundary_pulse);
    expect_same("bank_usable", want.bank_usable, got.bank_usable);
    expect_same("chan_active", want.chan_active, got.chan_active);
    expect_same("log_en", want.log_en, got.log_en);
    expect_same("activate_ready", want.activate_ready, got.activate_ready);
    expect_same("reboot_req", want.reboot_req, got.reboot_req);
    expect_same("spi_div", want.spi_div, got.spi_div);
    expect_same("flash_timeout", want.flash_timeout, got.flash_timeout);
    expect_same("hdr.number", want.hdr.number, got.hdr.number);
    expect_same("hdr.start_mtime", want.hdr.start_mtime, got.hdr.start_mtime);
    expect_same("hdr.start_tick", want.hdr.start_tick, got.hdr.start_tick);
    expect_same("hdr.length_sec", want.hdr.length_sec, got.hdr.length_sec);
    expect_same("hdr.length_ticks", want.hdr.length_ticks, got.hdr.length_ticks);
    expect_same("hdr.version", want.hdr.version, got.hdr.version);
    expect_same("hdr.source", want.hdr.source, got.hdr.source);
    expect_same("hdr.safe", want.hdr.safe, got.hdr.safe);
    expect_same("hdr.mask_changed", want.hdr.mask_changed, got.hdr.mask_changed);
    expect_same("hdr_chan_mask", want.hdr.mask, got.hdr.mask);
    expect_same("rail_en_req", want.rail_en_req, got.rail_en_req);
    expect_same("chan_en_req", want.chan_en_req, got.chan_en_req);
    for (int r = 0; r < 4; ++r) {
      expect_same("rail_delta", want.rail_delta[r], got.rail_delta[r]);
      expect_same("rail_on_step", want.rail_on_step[r], got.rail_on_step[r]);
      expect_same("rail_chmask", want.rail_chmask[r], got.rail_chmask[r]);
    }
    for (int c = 0; c < 16; ++c) expect_same("chan_step", want.chan_step[c], got.chan_step[c]);
    expect_same("rail_tol", want.rail_tol, got.rail_tol);
    expect_same("rail_holdoff_ms", want.rail_holdoff_ms, got.rail_holdoff_ms);
    expect_same("rail_settle", want.rail_settle, got.rail_settle);
    expect_same("rail_mask_time", want.rail_mask_time, got.rail_mask_time);
    expect_same("rail_window", want.rail_window, got.rail_window);
    expect_same("rail_base_shift", want.rail_base_shift, got.rail_base_shift);
    expect_same("cmd_clear_valid", want.cmd_clear_valid, got.cmd_clear_valid);
    expect_same("cmd_notice_valid", want.cmd_notice_valid, got.cmd_notice_valid);
    if (want.cmd_clear_valid || want.cmd_notice_valid) {
      expect_same("cmd_rail", want.cmd_rail, got.cmd_rail);
      expect_same("cmd_value", want.cmd_value, got.cmd_value);
    }
    expect_same("m_log_valid", want.m_log_valid, got.m_log_valid);
    if (want.m_log_valid) expect_same("m_log_data", want.m_log_data, got.m_log_data);
    expect_same("irq", want.irq, got.irq);
    expect_same("scrub_period", want.scrub_period, got.scrub_period);
    expect_same("upl_cmd_valid", want.upl_cmd_valid, got.upl_cmd_valid);
    if (want.upl_cmd_valid) {
      expect_same("upl_cmd_op", want.upl_cmd_op, got.upl_cmd_op);
      expect_same("upl_cmd_value", want.upl_cmd_value, got.upl_cmd_value);
    }
    expect_same("pb_req_valid", want.pb_req_valid, got.pb_req_valid);
    if (want.pb_req_valid) {
      expect_same("pb_req_we", want.pb_req_we, got.pb_req_we);
      expect_same("pb_req_addr", want.pb_req_addr, got.pb_req_addr);
      if (want.pb_req_we) expect_same("pb_req_wdata", want.pb_req_wdata, got.pb_req_wdata);
    }
    expect_same("raw_en", want.raw_en, got.raw_en);
    expect_same("raw_rate", want.raw_rate, got.raw_rate);
    expect_same("raw_burst", want.raw_burst, got.raw_burst);
    expect_same("bank_records", want.bank_records, got.bank_records);
    expect_same("hk_due", want.hk_due, got.hk_due);
    for (int word = 0; word < sysmodel::kHkWords; ++word) expect_same("hk_data", want.hk_data[word], got.hk_data[word]);
  }

  std::shared_ptr<VerilatedContext> context_;
  std::unique_ptr<Vbrn_sys> dut_;
  sysmodel::SysModel model_;
  brn::Watchdog watchdog_;
  Inputs in_;
  Outputs last_;
  uint64_t tick_ = 0;
  uint64_t init_at_ = 0;
  uint64_t mismatches_ = 0;
  std::vector<PublicVar> public_vars_;
  std::deque<BusOpPtr> writes_;
  std::deque<BusOpPtr> reads_;
};

}  // namespace sysbench

#endif  // BRN_SYS_BENCH_H
