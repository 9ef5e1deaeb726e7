// ============================================================================
// cfg_bench.h : configuration engine bench, flash and bus models
// ============================================================================

#ifndef CFG_BENCH_H
#define CFG_BENCH_H

#include <cstdint>
#include <deque>
#include <functional>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vbrn_cfg.h"
#include "Vbrn_cfg___024root.h"
#include "brn_crc.h"
#include "brn_flash.h"
#include "brn_image.h"
#include "test_runner.h"

namespace cfgtb {

// ---- Transfers seen at the ports ----------------------------------------------

struct TableWrite {
  int      bank  = 0;
  int      table = 0;
  int      addr  = 0;
  uint32_t data  = 0;
  bool operator==(const TableWrite& other) const {
    return bank == other.bank && table == other.table && addr == other.addr && data == other.data;
  }
};

struct RecordWrite {
  uint64_t tick    = 0;
  int      bank    = 0;
  int      source  = 0;
  int      version = 0;
  bool     intact  = false;
  bool     bad     = false;
};

struct LogEntry {
  uint64_t tick = 0;
  int      code = 0;
  uint32_t arg  = 0;
};

struct PageRead {
  uint64_t tick = 0;
  uint32_t data = 0;
};

struct UploadEnd {
  uint64_t tick   = 0;
  uint32_t status = 0;
};

struct ScrubAnswer {
  uint64_t tick          = 0;
  int      addr          = 0;
  bool     corrected     = false;
  bool     uncorrectable = false;
};

struct Activation {
  uint64_t tick = 0;
  int      bank = 0;
  bool     safe = false;
};

constexpr int kLogBootGood    = 0x10;
constexpr int kLogImageBad    = 0x11;
constexpr int kLogSafeMode    = 0x12;
constexpr int kLogTimeout     = 0x13;
constexpr int kLogFsmRecover  = 0x05;
constexpr int kLogUnitCfg     = 1;
constexpr int kTableNetwork   = 8;
constexpr int kTableAnomaly   = 9;
constexpr int kParamWritten   = 154;
constexpr int kAnomFirstRegion = 18;
constexpr uint32_t kAnomSection = 10448;
constexpr uint32_t kAnomRowBytes = 24;
constexpr uint32_t kRegionTable = 11984;

// ---- Expected writes from the specification's layout -----------------------------

// Parameter word ranges of the tables, in table id order.
struct ParamRange {
  int first;
  int count;
};
constexpr ParamRange kParamRanges[8] = {{0, 32}, {32, 16}, {48, 8}, {56, 4}, {60, 16}, {76, 57}, {133, 4}, {137, 17}};

inline TableWrite param_write(int bank, int word, uint32_t data) {
  for (int table = 0; table < 8; ++table) {
    if (word >= kParamRanges[table].first && word < kParamRanges[table].first + kParamRanges[table].count) {
      return {bank, table, word - kParamRanges[table].first, data};
    }
  }
  return {bank, -1, -1, data};
}

inline void add_param_writes(std::vector<TableWrite>& out, const std::vector<uint8_t>& image, int bank) {
  for (int word = 0; word < kParamWritten; ++word) {
    out.push_back(param_write(bank, word, brn::load_le32(&image[brn::kParamOffset + 4 * word])));
  }
}

inline void add_row_writes(std::vector<TableWrite>& out, const std::vector<uint8_t>& image, int bank, int row) {
  for (int word = 0; word < 18; ++word) {
    const uint32_t data = brn::load_le32(&image[brn::kNetOffset + brn::kRowBytes * row + 4 * word]);
    out.push_back({bank, kTableNetwork, row << 5 | word, data});
  }
}

// Anomaly row r: words 0 to 3 weights, 4 and 5 thresholds, at {r, word} of table 9
inline void add_anomaly_row_writes(std::vector<TableWrite>& out, const std::vector<uint8_t>& image, int bank, int row) {
  for (int word = 0; word < 6; ++word) {
    const uint32_t data = brn::load_le32(&image[kAnomSection + kAnomRowBytes * row + 4 * word]);
    out.push_back({bank, kTableAnomaly, row << 5 | word, data});
  }
}

inline std::vector<TableWrite> image_writes(const std::vector<uint8_t>& image, int bank) {
  std::vector<TableWrite> out;
  add_param_writes(out, image, bank);
  for (int row = 0; row < brn::kNetRows; ++row) add_row_writes(out, image, bank, row);
  for (int row = 0; row < 64; ++row) add_anomaly_row_writes(out, image, bank, row);
  return out;
}

inline std::vector<TableWrite> region_writes(const std::vector<uint8_t>& image, int bank, int region) {
  std::vector<TableWrite> out;
  if (region == 0) {
    add_param_writes(out, image, bank);
  } else if (region < kAnomFirstRegion) {
    for (int row = 8 * (region - 1); row < 8 * region; ++row) add_row_writes(out, image, bank, row);
  } else {
    const int first = 8 * (region - kAnomFirstRegion);
    for (int row = first; row < first + 8; ++row) add_anomaly_row_writes(out, image, bank, row);
  }
  return out;
}

inline uint32_t region_offset(int region) {
  if (region == 0) return brn::kParamOffset;
  if (region < kAnomFirstRegion) return brn::kNetOffset + (region - 1) * 8 * brn::kRowBytes;
  return kAnomSection + (region - kAnomFirstRegion) * 8 * kAnomRowBytes;
}

inline uint32_t region_length(int region) { return region == 0 ? 640 : region < kAnomFirstRegion ? 576 : 192; }

// ---- Documented safe set ---------------------------------------------------------

// Field values of the safe set table in the unit's specification section.
inline std::vector<TableWrite> safe_writes() {
  brn::ImageParams params;
  for (auto& channel : params.ingress) {
    channel.thresh     = 60;
    channel.rearm      = 20;
    channel.base_shift = 6;
    channel.gap        = 4;
    channel.hold       = 300;
  }
  for (auto& lane : params.shaper) {
    lane.rise       = 16;
    lane.flat       = 8;
    lane.pileup_pre = 0;
    lane.pz         = 25472;
    lane.norm_gain  = 41735;
    lane.norm_shift = 32;
  }
  for (auto& window : params.window) window = 32;
  for (int pattern = 0; pattern < brn::kNumPatterns; ++pattern) {
    const bool anti  = pattern & 0x30;
    const bool inner = pattern & 0x0F;
    params.rule[pattern] = (anti && inner) ? 2 : ((pattern & 3) == 3 ? 1 : 0);
  }
  for (auto& gain : params.gain) gain = 4096;
  for (auto& offset : params.offset) offset = 0;
  for (int energy = 0; energy < 6; ++energy) {
    for (int level = 0; level < 19; ++level) params.thermo[19 * energy + level] = static_cast<uint16_t>(100 + 11 * level);
  }
  params.margin = 0;
  params.enable = false;
  params.anom_enable = false;
  params.anom_thresh = 0;
  for (auto& prescale : params.prescale) prescale = 1;
  params.token_bucket = 0;
  params.anom_prescale = 0;

  const auto words = brn::encode_params(params);
  std::vector<TableWrite> out;
  for (int word = 0; word < kParamWritten; ++word) out.push_back(param_write(0, word, words[word]));
  return out;
}

// ---- Images ----------------------------------------------------------------------

inline std::vector<uint8_t> make_image(uint16_t version, uint64_t seed, brn::CorruptionSpec corruption = {}) {
  std::mt19937_64 rng(seed);
  std::array<brn::ShaperSetting, brn::kNumLanes> lanes{};
  const brn::Image image = brn::default_image(version, rng, lanes);
  return brn::build_image(image, corruption);
}

// ---- Bench -----------------------------------------------------------------------

class Bench {
 public:
  explicit Bench(uint64_t budget = 40000000) : watchdog_(budget) {
    context_ = brn::make_context();
    dut_     = std::make_unique<Vbrn_cfg>(context_.get());
    dut_->clk_free           = 0;
    dut_->tick_en            = 1;
    dut_->upl_cmd_valid      = 0;
    dut_->upl_cmd_op         = 0;
    dut_->upl_cmd_value      = 0;
    dut_->pb_req_valid       = 0;
    dut_->pb_req_we          = 0;
    dut_->pb_req_addr        = 0;
    dut_->pb_req_wdata       = 0;
    dut_->s_scrub_valid      = 0;
    dut_->s_scrub_addr       = 0;
    dut_->rst_n              = 0;
    dut_->init_done          = 0;
    dut_->spi_div            = 1;
    dut_->flash_timeout      = 512;
    dut_->cur_bank           = 0;
    dut_->cur_parity         = 0;
    dut_->boundary_pulse     = 0;
    dut_->half_closed_valid  = 0;
    dut_->half_closed_parity = 0;
    dut_->spi_miso           = 1;
    dut_->cfg_wr_ready       = 0;
    dut_->activate_ready     = 0;
    dut_->reboot_req         = 0;
    dut_->reload_req_valid   = 0;
    dut_->reload_req_bank    = 0;
    dut_->reload_req_region  = 0;
    dut_->m_log_ready        = 0;
    dut_->eval();
  }

  ~Bench() {
    dut_->final();
    brn::write_coverage(*context_);
  }

  Vbrn_cfg& dut() { return *dut_; }
  brn::SpiFlash& flash() { return flash_; }
  const brn::SpiFlash& flash() const { return flash_; }
  uint64_t now() const { return tick_; }

  // ---- Knobs ----
  double   write_ready_chance = 1.0;
  double   log_ready_chance   = 1.0;
  int      init_ticks         = 520;
  bool     check_pins         = true;
  // Clock only while busy or while a request arrives, as the clock gate does.
  bool     gate_clock         = false;
  uint64_t gated_ticks        = 0;
  uint64_t gate_errors        = 0;

  // ---- Records of the run ----
  std::vector<TableWrite>  writes;
  std::vector<uint64_t>    write_ticks;
  std::vector<RecordWrite> records;
  std::vector<LogEntry>    logs;
  std::vector<Activation>  activations;
  std::vector<uint64_t>    swap_sets;
  std::vector<uint64_t>    swap_clears;
  std::vector<uint64_t>    boot_done_pulses;
  std::vector<bool>        reload_results;
  std::vector<std::string> pin_errors;
  std::vector<PageRead>    page_reads;
  std::vector<uint64_t>    page_taken;
  std::vector<UploadEnd>   upload_ends;
  std::vector<ScrubAnswer> scrub_answers;
  std::vector<uint64_t>    scrub_taken;
  uint64_t                 fn_corrected     = 0;
  uint64_t                 fn_uncorrectable = 0;
  uint64_t                 log_drops      = 0;
  uint64_t                 init_done_tick = 0;

  // ---- Period model ----
  bool sys_active  = false;
  int  sys_parity  = 0;
  int  sys_bank    = 0;
  bool sys_pending = false;
  std::vector<uint64_t> boundaries;

  void set_reset(bool active) {
    in_reset_ = active;
    if (active) {
      reset_ticks_ = 0;
      dut_->init_done = 0;
      sys_active = false;
      sys_parity = 0;
      sys_bank = 0;
      sys_pending = false;
      ack_ = false;
      boundary_out_ = false;
    }
  }

  void reset(int ticks = 4) {
    set_reset(true);
    for (int index = 0; index < ticks; ++index) step();
    set_reset(false);
  }

  // Requests a scheduled boundary at the next tick.
  void schedule_boundary() { boundary_request_ = true; }

  void close_half(int parity) { close_request_ = parity; }

  void request_reboot() { reboot_request_ = true; }

  // ---- Upload commands, as the register file issues them ----

  // Offers the command in the next tick; the result is known after that step.
  void command(int op, int value) {
    command_request_ = true;
    command_op_      = op;
    command_value_   = value;
  }

  bool command_now(int op, int value) {
    command(op, value);
    step();
    return last_accept_;
  }

  bool last_accept() const { return last_accept_; }

  // ---- Page buffer accesses, each held until taken ----
  void page_write(int addr, uint32_t data) { page_queue_.push_back({true, addr, data}); }
  void page_read(int addr) { page_queue_.push_back({false, addr, 0}); }
  bool page_idle() const { return page_queue_.empty(); }

  void fill_page(const std::vector<uint8_t>& bytes) {
    for (int word = 0; word < 64; ++word) page_write(word, brn::load_le32(&bytes[4 * word]));
  }

  // ---- Scrub requests ----
  void scrub(int addr) { scrub_queue_.push_back(addr); }
  bool scrub_idle() const { return scrub_queue_.empty(); }

  bool wait_upload(uint64_t limit = 8000000) {
    return run_until([this] { return !(dut_->upload_status >> 3 & 1) && !dut_->cfg_busy && !dut_->busy; },
                     limit);
  }

  void request_reload(int bank, int region) {
    reload_valid_  = true;
    reload_bank_   = bank;
    reload_region_ = region;
  }

  bool reload_waiting() const { return reload_valid_; }

  void step() {
    Vbrn_cfg& d = *dut_;

    // Inputs of this tick
    d.rst_n = in_reset_ ? 0 : 1;
    if (!in_reset_ && !d.init_done && ++reset_ticks_ >= init_ticks) {
      d.init_done    = 1;
      init_done_tick = tick_;
    }
    d.spi_miso           = flash_.step(tick_, d.spi_cs_n, d.spi_sclk, d.spi_mosi);
    d.cfg_wr_ready       = chance(write_ready_chance);
    d.m_log_ready        = chance(log_ready_chance);
    d.activate_ready     = ack_;
    d.boundary_pulse     = boundary_out_;
    d.cur_bank           = sys_bank;
    d.cur_parity         = sys_parity;
    d.reboot_req         = reboot_request_;
    reboot_request_      = false;
    d.half_closed_valid  = close_request_ >= 0;
    d.half_closed_parity = close_request_ > 0;
    close_request_       = -1;
    d.reload_req_valid   = reload_valid_;
    d.reload_req_bank    = reload_bank_;
    d.reload_req_region  = reload_region_;
    // Like the system unit, the register side offers no page-buffer write while a
    // PROGRAM runs, and the write waits for its end.
    const bool program_running = ((d.upload_status >> 3) & 1u) && (d.upload_status & 7u) == 2u;
    d.pb_req_valid = !in_reset_ && !page_queue_.empty() && !(page_queue_.front().write && program_running);
    if (d.pb_req_valid) {
      d.pb_req_we    = page_queue_.front().write;
      d.pb_req_addr  = page_queue_.front().addr;
      d.pb_req_wdata = page_queue_.front().data;
    }
    d.s_scrub_valid = !in_reset_ && !scrub_queue_.empty();
    if (d.s_scrub_valid) d.s_scrub_addr = scrub_queue_.front();
    d.clk_free           = 0;
    d.upl_cmd_valid      = 0;
    d.upl_cmd_op         = command_op_;
    d.upl_cmd_value      = command_value_;
    d.eval();
    check_gate(false);

    // The register file pulses the command only when the engine accepts it.
    if (command_request_) {
      last_accept_     = d.upl_cmd_accept;
      d.upl_cmd_valid  = d.upl_cmd_accept;
      command_request_ = false;
      d.eval();
    }

    const bool enabled = in_reset_ || !gate_clock || d.busy || d.reboot_req || d.reload_req_valid ||
                         d.half_closed_valid || d.boundary_pulse || d.upl_cmd_valid || d.pb_req_valid ||
                         d.s_scrub_valid;
    d.tick_en = enabled && !in_reset_;
    // The gate's latch is open only while clk_free is low, so it must see tick_en now
    d.eval();

    // Transfers taken at this edge
    if (!in_reset_ && enabled) sample_transfers();
    if (!in_reset_ && !enabled) sample_system();

    d.clk_free = 1;
    if (!enabled) ++gated_ticks;
    d.eval();
    check_gate(enabled);
    ++tick_;
    watchdog_.tick();

    if (check_pins && in_reset_ && (!d.spi_cs_n || d.spi_sclk || d.spi_mosi)) {
      pin_errors.push_back("pins active in reset at tick " + std::to_string(tick_));
    }
  }

  void run(uint64_t ticks) {
    for (uint64_t index = 0; index < ticks; ++index) step();
  }

  // Runs until the condition holds, at most the given number of ticks.
  bool run_until(const std::function<bool()>& done, uint64_t limit) {
    for (uint64_t index = 0; index < limit; ++index) {
      if (done()) return true;
      step();
    }
    return done();
  }

  bool wait_boot(uint64_t limit = 8000000) {
    return run_until([this] { return dut_->boot_status >> 9 & 1 && !dut_->cfg_busy && !dut_->busy; }, limit);
  }

  bool wait_idle(uint64_t limit = 8000000) {
    return run_until([this] { return !dut_->cfg_busy && !dut_->busy && !reload_valid_; }, limit);
  }

  std::vector<LogEntry> logs_with(int code) const {
    std::vector<LogEntry> out;
    for (const auto& entry : logs) {
      if (entry.code == code) out.push_back(entry);
    }
    return out;
  }

 private:
  bool chance(double probability) {
    if (probability >= 1.0) return true;
    return std::bernoulli_distribution(probability)(brn::rng());
  }

  // The engine's own clock must pulse in exactly the ticks the bench steps its model
  void check_gate(bool expected) {
    const bool clock = dut_->rootp->brn_cfg__DOT__clk;
    if (clock == expected) return;
    if (gate_errors++ < 4) {
      FAIL_CHECK("engine clock " << clock << " with clk_free " << int(dut_->clk_free) << " at tick " << tick_
                                 << ", expected " << expected);
    }
  }

  void sample_transfers() {
    Vbrn_cfg& d = *dut_;

    if (d.cfg_wr_valid && d.cfg_wr_ready) {
      writes.push_back({d.cfg_wr_bank, d.cfg_wr_table, d.cfg_wr_addr, d.cfg_wr_data});
      write_ticks.push_back(tick_);
    }
    if (d.rec_wr_valid) {
      records.push_back({tick_, d.rec_wr_bank, d.rec_wr_source, d.rec_wr_version, d.rec_wr_intact != 0,
                         d.rec_wr_bad != 0});
    }
    if (d.m_log_valid && d.m_log_ready) logs.push_back({tick_, static_cast<int>(d.m_log_data >> 24), d.m_log_data & 0xFFFFFFu});
    if (d.log_drop_pulse) ++log_drops;
    if (d.swap_set_valid) swap_sets.push_back(tick_);
    if (d.swap_clear_valid) swap_clears.push_back(tick_);
    if (d.boot_done_pulse) boot_done_pulses.push_back(tick_);
    if (d.reload_done_valid) reload_results.push_back(d.reload_done_ok != 0);
    if (d.reload_req_valid && d.reload_req_ready) reload_valid_ = false;
    if (d.pb_rsp_valid) page_reads.push_back({tick_, d.pb_rsp_data});
    if (d.pb_req_valid && d.pb_req_ready) {
      page_taken.push_back(tick_);
      page_queue_.pop_front();
    }
    if (d.upload_done_pulse) upload_ends.push_back({tick_, d.upload_status});
    if (d.scrub_rsp_valid) {
      scrub_answers.push_back({tick_, 0, d.scrub_rsp_corrected != 0, d.scrub_rsp_uncorrectable != 0});
    }
    if (d.s_scrub_valid && d.s_scrub_ready) {
      scrub_taken.push_back(tick_);
      scrub_queue_.pop_front();
    }
    fn_corrected += d.fn_corrected;
    fn_uncorrectable += d.fn_uncorrectable;
    sample_system();
  }

  void sample_system() {
    Vbrn_cfg& d = *dut_;

    // Period model, as the system unit: a forced boundary is acknowledged in the
    // tick after it, and the pending swap is taken at a scheduled boundary.
    if (d.swap_clear_valid) sys_pending = false;
    if (d.swap_set_valid) sys_pending = true;
    const bool forced   = d.activate_valid && !ack_;
    const bool boundary = forced || boundary_request_;
    boundary_request_   = false;
    ack_                = false;
    boundary_out_       = false;
    if (boundary) {
      if (forced) {
        activations.push_back({tick_, d.activate_bank, d.activate_safe != 0});
        sys_bank = d.activate_bank;
        ack_     = true;
      } else {
        sys_bank ^= sys_pending ? 1 : 0;
      }
      sys_pending   = false;
      sys_parity    = sys_active ? !sys_parity : 0;
      sys_active    = true;
      boundary_out_ = true;
      boundaries.push_back(tick_);
    }
  }

  std::shared_ptr<VerilatedContext> context_;
  std::unique_ptr<Vbrn_cfg>         dut_;
  brn::SpiFlash                     flash_;
  brn::Watchdog                     watchdog_;
  uint64_t                          tick_             = 1;
  bool                              in_reset_         = true;
  int                               reset_ticks_      = 0;
  bool                              ack_              = false;
  bool                              boundary_out_     = false;
  bool                              boundary_request_ = false;
  int                               close_request_    = -1;
  bool                              reboot_request_   = false;
  bool                              reload_valid_     = false;
  int                               reload_bank_      = 0;
  int                               reload_region_    = 0;
  struct PageAccess {
    bool     write;
    int      addr;
    uint32_t data;
  };
  std::deque<PageAccess>            page_queue_;
  std::deque<int>                   scrub_queue_;
  bool                              command_request_  = false;
  int                               command_op_       = 0;
  int                               command_value_    = 0;
  bool                              last_accept_      = false;
};

}  // namespace cfgtb

#endif  // CFG_BENCH_H
