// ============================================================================
// brn_env.h : top-level testbench environment around brn_top
// ============================================================================

#ifndef BRN_ENV_H
#define BRN_ENV_H

#include <algorithm>
#include <array>
#include <cstdint>
#include <cstdio>
#include <functional>
#include <iterator>
#include <map>
#include <memory>
#include <optional>
#include <set>
#include <sstream>
#include <string>
#include <vector>

#include "brn_axil.h"
#include "brn_axis.h"
#include "brn_events.h"
#include "brn_flash.h"
#include "brn_image.h"
#include "brn_model.h"
#include "brn_sense.h"
#include "brn_tb_regs.h"
#include "test_runner.h"

namespace brn {

// A histogram packet cut short by a recovery still carries the full payload length in
// its header, so the word count decides whether it can be decoded.
inline bool complete_histogram(const Packet& packet) {
  return packet.type == kPacketHistogram && packet.length == kHistPayload &&
         packet.words.size() == std::size_t(kHistPayload + 5);
}

constexpr uint64_t kInitTicks = 520;

const char* counter_name(int index);

struct EnvConfig {
  GeneratorConfig generator{};
  Backpressure    backpressure{};
  int             axil_max_delay = 3;
  double          axil_ready     = 0.7;
  uint64_t        budget         = 20000000;  // cycles
  int             reset_cycles   = 8;
};

// Outputs of the block as seen in one tick.
struct TopOutputs {
  AxilSeen axil{};
  bool     tvalid  = false;
  uint32_t tdata   = 0;
  bool     tlast   = false;
  bool     sclk    = false;
  bool     cs_n    = true;
  bool     mosi    = false;
  uint8_t  rail_en = 0;
  uint16_t chan_en = 0;
  bool     irq     = false;
};

// One reset epoch: from a reset release to the next reset.
struct Epoch {
  uint64_t                             origin = 0;  // testbench tick with LOCAL_TICK = 0
  std::unique_ptr<model::EventModel>   model;
  std::vector<Packet>                  packets;
  std::vector<uint64_t>                second_ticks;  // expected, testbench ticks
  std::vector<uint64_t>                pps_first_high;
  // Image slot of the model for each (source, version) named in a header; slot 0 by default.
  std::map<uint32_t, int> image_slots;
  int slot_of(int source, uint16_t version) const {
    const auto found = image_slots.find(uint32_t(source) << 16 | version);
    return found == image_slots.end() ? 0 : found->second;
  }

  // Counts the event model leaves out (raw-event outcomes), added before a comparison.
  std::function<void(std::map<uint32_t, model::Counters>&, const std::vector<model::Boundary>&)> add_counts;

  // LOCAL_TICK = tick - origin + shift, with the shift changed by public writes.
  std::vector<std::pair<uint64_t, uint32_t>> shifts;

  uint32_t local(uint64_t tick) const {
    uint32_t shift = 0;
    for (const auto& entry : shifts) {
      if (entry.first <= tick) shift = entry.second;
    }
    return static_cast<uint32_t>(tick - origin + shift);
  }

  // Testbench tick at which LOCAL_TICK showed the value, searched segment by segment
  // from the latest, among ticks up to latest.
  uint64_t bench_tick(uint32_t value, uint64_t latest = ~uint64_t{0}) const {
    for (std::size_t index = shifts.size(); index-- > 0;) {
      const uint64_t from = shifts[index].first;
      const uint64_t to   = index + 1 < shifts.size() ? shifts[index + 1].first : ~uint64_t{0};
      const uint64_t tick = from + static_cast<uint32_t>(value - local(from));
      if (tick >= from && tick < to && tick <= latest) return tick;
    }
    return origin + value;
  }
};

template <class Top>
class Env {
 public:
  explicit Env(const EnvConfig& config)
      : config_(config),
        context_(make_context()),
        top_(std::make_unique<Top>(context_.get(), "top")),
        watchdog_(config.budget),
        generator_(config.generator),
        axil_(seed() ^ 0xA5),
        sink_(seed() ^ 0x5A),
        sense_(seed() ^ 0x33) {
    context_->fatalOnError(false);
    axil_.set_delays(config.axil_max_delay, config.axil_ready);
    sink_.set_backpressure(config.backpressure);
    sink_.on_packet([this](const Packet& packet) { take_packet(packet); });
    top_->clk   = 0;
    top_->rst_n = 0;
    top_->eval();
    post_ = read_outputs();
  }

  ~Env() {
    top_->final();
    write_coverage(*context_);
  }

  Top& top() { return *top_; }
  VerilatedContext& context() { return *context_; }
  EventGenerator& generator() { return generator_; }
  SpiFlash& flash() { return flash_; }
  AxisSink& sink() { return sink_; }
  AxilMaster& axil() { return axil_; }
  CurrentSense& sense() { return sense_; }
  uint64_t now() const { return tick_; }
  Epoch& epoch() { return *epochs_.back(); }
  const std::vector<std::unique_ptr<Epoch>>& epochs() const { return epochs_; }
  const TopOutputs& outputs() const { return post_; }
  bool in_reset() const { return !rst_n_; }
  const std::vector<std::string>& errors() const { return errors_; }

  // Local tick of a testbench tick in the current epoch.
  uint32_t local(uint64_t tick) const { return epochs_.back()->local(tick); }
  // A public write of LOCAL_TICK: from the given tick on, LOCAL_TICK reads value.
  void note_local_write(uint64_t tick, uint32_t value) {
    Epoch& current = *epochs_.back();
    current.shifts.push_back({tick, static_cast<uint32_t>(value - static_cast<uint32_t>(tick - current.origin))});
  }

  // ---- Clock --------------------------------------------------------------------

  void cycle() {
    watchdog_.tick();
    drive_inputs();
    context_->time(2 * tick_);
    top_->clk = 0;
    top_->eval();
    for (auto& hook : low_hooks_) hook(tick_);
    const TopOutputs pre = read_outputs();
    if (rst_n_) {
      axil_.edge(axil_pins_, pre.axil, tick_);
      sink_.edge(tick_, tready_, pre.tvalid, pre.tdata, pre.tlast);
    }
    context_->time(2 * tick_ + 1);
    top_->clk = 1;
    top_->eval();
    post_ = read_outputs();
    reset_checks();
    if (context_->gotError() && !assertion_reported_) {
      assertion_reported_ = true;
      error("simulation error (assertion) at tick " + std::to_string(tick_));
    }
    for (auto& hook : hooks_) hook(tick_);
    ++tick_;
  }

  void run(uint64_t cycles) {
    for (uint64_t index = 0; index < cycles; ++index) cycle();
  }

  bool run_until(const std::function<bool()>& done, uint64_t limit) {
    for (uint64_t index = 0; index < limit; ++index) {
      if (done()) return true;
      cycle();
    }
    return done();
  }

  void add_hook(std::function<void(uint64_t)> hook) { hooks_.push_back(std::move(hook)); }

  // Runs after the falling edge, with the inputs of the tick applied and clk low
  void add_low_hook(std::function<void(uint64_t)> hook) { low_hooks_.push_back(std::move(hook)); }

  // Random sources of a case that starts from a shared boot, each seeded from the case
  // seed as at construction, and the cycle budget of the case.
  void reseed(uint64_t case_seed, uint64_t generator_seed) {
    generator_.reseed(generator_seed);
    axil_.reseed(case_seed ^ 0xA5);
    sink_.reseed(case_seed ^ 0x5A);
    sense_.reseed(case_seed ^ 0x33);
  }
  void set_budget(uint64_t budget) { watchdog_.set_budget(budget); }

  // ---- Reset --------------------------------------------------------------------

  // Holds rst_n low for the given cycles. Pending bus transfers are dropped; the first
  // access of the new epoch is presented in the first tick after reset. The detector
  // inputs go quiet until the stimulus is started again after the activation.
  void reset(int cycles = -1) {
    if (cycles < 0) cycles = config_.reset_cycles;
    rst_n_ = false;
    generator_.quiet();
    axil_.reset();
    sink_.reset();
    run(static_cast<uint64_t>(cycles));
    const uint64_t last_low = tick_ - 1;
    rst_n_ = true;
    start_epoch(last_low + 1);
  }

  // ---- Register access -------------------------------------------------------------

  uint32_t read(uint16_t address, uint8_t* response = nullptr, uint64_t limit = 20000) {
    const int id = axil_.read(address);
    if (!run_until([&] { return axil_.done(id); }, limit)) {
      error("read of 0x" + hex(address) + " did not complete");
      return 0;
    }
    if (response) *response = axil_.result(id).resp;
    return axil_.result(id).data;
  }

  uint8_t write(uint16_t address, uint32_t data, uint8_t strobe = 0xF, uint64_t limit = 20000) {
    const int id = axil_.write(address, data, strobe);
    if (!run_until([&] { return axil_.done(id); }, limit)) {
      error("write of 0x" + hex(address) + " did not complete");
      return 0xFF;
    }
    if (address == reg::kScrubPeriod && axil_.result(id).resp == kRespOkay) {
      const AxilResult& result = axil_.result(id);
      epoch().model->scrub_schedule().set_period(std::max(result.accept_tick, result.data_tick), data & 0x3F);
    }
    return axil_.result(id).resp;
  }

  bool write_ok(uint16_t address, uint32_t data) {
    const uint8_t response = write(address, data);
    if (response != kRespOkay) error("write of 0x" + hex(address) + " answered " + std::to_string(response));
    return response == kRespOkay;
  }

  // ---- Boot and stimulus --------------------------------------------------------------

  // Polls BOOT_STATUS until boot done; returns the final value.
  std::optional<uint32_t> wait_boot(uint64_t limit = 3000000, uint64_t poll = 4096) {
    const uint64_t end = tick_ + limit;
    while (tick_ < end) {
      const uint32_t status = read(reg::kBootStatus);
      if (status & reg::kBootDone) return status;
      run(poll);
    }
    error("boot did not finish within " + std::to_string(limit) + " ticks");
    return std::nullopt;
  }

  // Starts noise and particles a little after now; until then every channel holds its
  // constant baseline, so the exact activation tick does not matter to the model.
  void start_stimulus(uint64_t delay = 256) {
    epochs_.back()->model->set_processing_from(tick_);
    generator_.start(tick_ + delay);
  }

  // ---- PPS ------------------------------------------------------------------------

  // pps is sampled high first in the given tick and held for 64 ticks. The edge is
  // recognized three ticks later; unless it only re-aligns, that edge tick is a second
  // tick, and a boundary decided there takes effect in the tick after it.
  void pps_at(uint64_t tick, bool second = true) {
    // Flywheel count in the edge tick against PPS_TOL (6,400 unless a test changes it).
    const uint64_t edge = tick + 3;
    const uint64_t flywheel = edge - last_align_ - 1;
    if (second != (flywheel > pps_tol_)) {
      error("testbench: PPS edge at " + std::to_string(tick) + " has flywheel count " + std::to_string(flywheel) +
            (second ? ", inside the tolerance" : ", outside the tolerance"));
    }
    last_align_ = edge;
    pps_high_.push_back(tick);
    std::sort(pps_high_.begin(), pps_high_.end());
    epoch().pps_first_high.push_back(tick);
    if (second) epoch().second_ticks.push_back(tick + 3);
  }

  // Drives PPS edges every spacing ticks from now on, count edges, running the clock.
  void pps_train(int count, uint64_t spacing, uint64_t first_delay = 1000) {
    uint64_t next = tick_ + first_delay;
    for (int index = 0; index < count; ++index) {
      pps_at(next);
      run(next + 4 - tick_);
      next += spacing;
    }
  }

  // ---- Histogram checks ----------------------------------------------------------------

  std::vector<HistogramPacket> histograms(const Epoch& epoch) const {
    std::vector<HistogramPacket> result;
    for (const Packet& packet : epoch.packets) {
      if (complete_histogram(packet)) result.push_back(decode_histogram(packet));
    }
    return result;
  }

  // Boundaries of the epoch from the packet headers (start tick of each period and the
  // end of the last one), checked against each other.
  std::vector<model::Boundary> boundaries(const Epoch& epoch, std::vector<std::string>* problems = nullptr) const {
    std::vector<model::Boundary> result;
    const auto hists = histograms(epoch);
    for (std::size_t index = 0; index < hists.size(); ++index) {
      const HistogramPacket& hist = hists[index];
      model::Boundary boundary;
      boundary.tick   = epoch.bench_tick(hist.start_tick, tick_);
      boundary.period = hist.period;
      boundary.bank   = epoch.slot_of(hist.source, hist.version);
      result.push_back(boundary);
      if (index + 1 < hists.size()) {
        const HistogramPacket& next = hists[index + 1];
        if (problems && next.period == hist.period + 1 &&
            static_cast<uint32_t>(next.start_tick - hist.start_tick) != hist.length_ticks) {
          problems->push_back("period " + std::to_string(hist.period) + " length " +
                              std::to_string(hist.length_ticks) + " but the next starts " +
                              std::to_string(static_cast<uint32_t>(next.start_tick - hist.start_tick)) + " later");
        }
      }
    }
    if (!hists.empty()) {
      const HistogramPacket& last = hists.back();
      model::Boundary boundary;
      boundary.tick   = epoch.bench_tick(last.start_tick + last.length_ticks, tick_);
      boundary.period = last.period + 1;
      result.push_back(boundary);
    }
    return result;
  }

  // Compares every histogram packet of the epoch with the model. Returns the number of
  // packets compared.
  int compare_with_model(const Epoch& epoch, const std::array<model::BankState, 2>& banks = {}) {
    std::vector<std::string> problems;
    const auto bounds = boundaries(epoch, &problems);
    for (const std::string& problem : problems) FAIL_CHECK(problem);
    epoch.model->drain();
    auto predicted = epoch.model->counters(bounds, banks);
    if (epoch.add_counts) epoch.add_counts(predicted, bounds);
    int compared = 0;
    for (const HistogramPacket& hist : histograms(epoch)) {
      const auto found = predicted.find(hist.period);
      if (found == predicted.end()) {
        FAIL_CHECK("no prediction for period " << hist.period);
        continue;
      }
      int shown = 0;
      for (int index = 0; index < model::kNumCounters; ++index) {
        note_check();
        if (hist.counters[index] != found->second[index] && shown < 8) {
          ++shown;
          FAIL_CHECK("period " << hist.period << " " << counter_name(index) << ": model " << found->second[index]
                               << ", packet " << hist.counters[index]);
        }
      }
      CHECK_EQ(hist.invalid, uint64_t{0});
      ++compared;
    }
    return compared;
  }

  // Packet headers against the PPS edges that were driven: every period after the first
  // starts in the tick after an expected second tick.
  void check_period_starts(const Epoch& epoch) {
    std::set<uint64_t> seconds;
    for (uint64_t tick : epoch.second_ticks) seconds.insert(tick + 1);
    for (const HistogramPacket& hist : histograms(epoch)) {
      if (hist.period == 0) continue;
      const uint64_t tick = epoch.bench_tick(hist.start_tick, tick_);
      if (!seconds.count(tick)) {
        auto near = seconds.lower_bound(tick > 64 ? tick - 64 : 0);
        FAIL_CHECK("period " << hist.period << " starts at local tick " << hist.start_tick << " (bench tick " << tick
                             << "), not the tick after a second tick; nearest expected "
                             << (near == seconds.end() ? 0 : *near));
      } else {
        note_check();
      }
    }
  }

  void check_clean() {
    for (const std::string& text : errors_) FAIL_CHECK(text);
    for (const std::string& text : sink_.errors()) FAIL_CHECK("stream: " << text);
    for (const std::string& text : axil_.errors()) FAIL_CHECK("AXI4-Lite: " << text);
    for (const std::string& text : flash_.errors()) FAIL_CHECK("flash: " << text);
    CHECK(errors_.empty());
  }

  void error(const std::string& text) {
    if (errors_.size() < 50) errors_.push_back(text);
  }

  static std::string hex(uint32_t value) {
    std::ostringstream out;
    out << std::hex << value;
    return out.str();
  }

 private:
  void start_epoch(uint64_t origin) {
    auto fresh    = std::make_unique<Epoch>();
    fresh->origin = origin;
    fresh->model  = std::make_unique<model::EventModel>(model_image_, &second_image_);
    fresh->model->set_processing_from(~uint64_t{0});
    fresh->shifts.push_back({origin, 0});
    last_align_ = origin - 1;
    epochs_.push_back(std::move(fresh));
    epochs_.back()->model->set_enable(0, post_.chan_en);
    schedule_scrub(*epochs_.back());
    last_chan_en_ = post_.chan_en;
  }

  // Scrub passes from reset values; writes of SCRUB_PERIOD are added by write().
  static void schedule_scrub(Epoch& epoch) {
    epoch.model->set_scrub_schedule(
        model::ScrubSchedule(epoch.origin + model::kScrubFirstStart, model::kScrubPeriodReset));
  }

 public:
  // Image the model of the next epoch runs with (the image the boot will activate), and
  // the image of slot 1 for periods after a swap.
  void set_model_image(const Image& image, const Image* second = nullptr) {
    model_image_  = image;
    second_image_ = second ? *second : image;
    if (!epochs_.empty()) {
      epochs_.back()->model = std::make_unique<model::EventModel>(model_image_, &second_image_);
      epochs_.back()->model->set_processing_from(~uint64_t{0});
      epochs_.back()->model->set_enable(0, post_.chan_en);
      schedule_scrub(*epochs_.back());
    }
  }

 private:
  void drive_inputs() {
    top_->rst_n = rst_n_ ? 1 : 0;

    // ADC streams, slot 0 on ticks divisible by four
    const int slot = static_cast<int>(tick_ % 4);
    std::array<uint16_t, 4> samples{};
    uint64_t data = 0;
    for (int lane = 0; lane < 4; ++lane) {
      samples[lane] = generator_.sample(4 * lane + slot, tick_);
      data |= uint64_t{samples[lane]} << (14 * lane);
    }
    top_->adc_data  = data;
    top_->adc_frame = slot == 0;
    if (rst_n_ && !epochs_.empty()) {
      Epoch& current = *epochs_.back();
      if (post_.chan_en != last_chan_en_) {
        current.model->set_enable(tick_ + 2, post_.chan_en);
        last_chan_en_ = post_.chan_en;
      }
      current.model->push_tick(tick_, slot, samples);
    }

    // Current sense
    const SenseDrive sense = sense_.drive(tick_, post_.rail_en, post_.chan_en);
    top_->sense_strobe = sense.strobe;
    top_->sense_rail   = sense.rail;
    top_->sense_data   = sense.data;

    // PPS. The edges are kept sorted, so only the latest one up to this tick can hold it high.
    const auto later = std::upper_bound(pps_high_.begin(), pps_high_.end(), tick_);
    top_->pps = later != pps_high_.begin() && tick_ < *std::prev(later) + 64;

    // SPI flash, answering the pins of this tick
    top_->spi_miso = flash_.step(tick_, post_.cs_n, post_.sclk, post_.mosi);

    // AXI4-Lite and AXI4-Stream
    axil_pins_ = AxilDrive{};
    axil_.drive(axil_pins_, tick_);
    top_->s_axil_awvalid = axil_pins_.awvalid;
    top_->s_axil_awaddr  = axil_pins_.awaddr;
    top_->s_axil_wvalid  = axil_pins_.wvalid;
    top_->s_axil_wdata   = axil_pins_.wdata;
    top_->s_axil_wstrb   = axil_pins_.wstrb;
    top_->s_axil_bready  = axil_pins_.bready;
    top_->s_axil_arvalid = axil_pins_.arvalid;
    top_->s_axil_araddr  = axil_pins_.araddr;
    top_->s_axil_rready  = axil_pins_.rready;
    tready_              = sink_.ready(tick_);
    top_->m_axis_tready  = tready_;
  }

  TopOutputs read_outputs() const {
    TopOutputs out;
    out.axil.awready = top_->s_axil_awready;
    out.axil.wready  = top_->s_axil_wready;
    out.axil.bvalid  = top_->s_axil_bvalid;
    out.axil.bresp   = top_->s_axil_bresp;
    out.axil.arready = top_->s_axil_arready;
    out.axil.rvalid  = top_->s_axil_rvalid;
    out.axil.rdata   = top_->s_axil_rdata;
    out.axil.rresp   = top_->s_axil_rresp;
    out.tvalid       = top_->m_axis_tvalid;
    out.tdata        = top_->m_axis_tdata;
    out.tlast        = top_->m_axis_tlast;
    out.sclk         = top_->spi_sclk;
    out.cs_n         = top_->spi_cs_n;
    out.mosi         = top_->spi_mosi;
    out.rail_en      = top_->rail_en;
    out.chan_en      = top_->chan_en;
    out.irq          = top_->irq;
    return out;
  }

  // Outputs after an edge that sampled rst_n low must hold their reset values.
  void reset_checks() {
    if (rst_n_) return;
    const TopOutputs& out = post_;
    const bool quiet = !out.axil.awready && !out.axil.wready && !out.axil.arready && !out.axil.bvalid &&
                       !out.axil.rvalid && !out.tvalid && !out.tlast && out.cs_n && !out.sclk && !out.mosi &&
                       out.rail_en == 0 && out.chan_en == 0 && !out.irq;
    if (!quiet && reset_faults_ < 5) {
      ++reset_faults_;
      std::ostringstream text;
      text << "output not at its reset value in reset at tick " << tick_ << ":" << (out.axil.awready ? " awready" : "")
           << (out.axil.wready ? " wready" : "") << (out.axil.arready ? " arready" : "")
           << (out.axil.bvalid ? " bvalid" : "") << (out.axil.rvalid ? " rvalid" : "") << (out.tvalid ? " tvalid" : "")
           << (out.tlast ? " tlast" : "") << (!out.cs_n ? " cs_n" : "") << (out.sclk ? " sclk" : "")
           << (out.mosi ? " mosi" : "") << (out.rail_en ? " rail_en" : "") << (out.chan_en ? " chan_en" : "")
           << (out.irq ? " irq" : "");
      error(text.str());
    }
  }

  void take_packet(const Packet& packet) {
    if (epochs_.empty()) {
      error("packet before the first reset release");
      return;
    }
    epochs_.back()->packets.push_back(packet);
    if (complete_histogram(packet)) {
      const HistogramPacket hist = decode_histogram(packet);
      uint64_t sum = 0;
      for (int index = 0; index <= model::kCntReload; ++index) sum += hist.counters[index];
      note_check();
      if (sum != hist.counters[model::kCntTrigger]) {
        FAIL_CHECK("conservation: period " << hist.period << " TRIGGER " << hist.counters[model::kCntTrigger]
                                           << " but counters 0 to 36 sum to " << sum);
      }
      uint64_t scored = hist.counters[model::kCntAmbiguous];
      for (int cls = 0; cls < 32; ++cls) scored += hist.counters[cls];
      if (hist.counters[model::kCntAnomalous] > scored) {
        FAIL_CHECK("conservation: period " << hist.period << " ANOMALOUS " << hist.counters[model::kCntAnomalous]
                                           << " above the " << scored << " class and AMBIGUOUS fates");
      }
      for (int index = model::kCntAnomalous + 1; index < 64; ++index) {
        if (hist.counters[index] != 0) FAIL_CHECK("period " << hist.period << " counter " << index << " is not 0");
      }
    }
  }

  EnvConfig                              config_;
  std::shared_ptr<VerilatedContext>      context_;
  std::unique_ptr<Top>                   top_;
  Watchdog                               watchdog_;
  EventGenerator                         generator_;
  SpiFlash                               flash_;
  AxilMaster                             axil_;
  AxisSink                               sink_;
  CurrentSense                           sense_;
  AxilDrive                              axil_pins_{};
  bool                                   tready_ = true;
  TopOutputs                             post_{};
  uint64_t                               tick_ = 0;
  bool                                   rst_n_ = false;
  bool                                   assertion_reported_ = false;
  int                                    reset_faults_ = 0;
  uint16_t                               last_chan_en_ = 0;
  uint64_t                               last_align_   = 0;
  uint64_t                               pps_tol_      = 6400;
  std::vector<uint64_t>                  pps_high_;
  std::vector<std::unique_ptr<Epoch>>    epochs_;
  std::vector<std::function<void(uint64_t)>> hooks_;
  std::vector<std::function<void(uint64_t)>> low_hooks_;
  std::vector<std::string>               errors_;
  Image                                  model_image_{};
  Image                                  second_image_{};
};

inline const char* counter_name(int index) {
  static const char* const names[] = {
      "CLASS0",   "CLASS1",   "CLASS2",   "CLASS3",   "CLASS4",   "CLASS5",    "CLASS6",    "CLASS7",
      "CLASS8",   "CLASS9",   "CLASS10",  "CLASS11",  "CLASS12",  "CLASS13",   "CLASS14",   "CLASS15",
      "CLASS16",  "CLASS17",  "CLASS18",  "CLASS19",  "CLASS20",  "CLASS21",   "CLASS22",   "CLASS23",
      "CLASS24",  "CLASS25",  "CLASS26",  "CLASS27",  "CLASS28",  "CLASS29",   "CLASS30",   "CLASS31",
      "VETO",     "PILEUP",   "AMBIGUOUS","DEADTIME", "RELOAD",   "TRIGGER",   "SINGLES0",  "SINGLES1",
      "SINGLES2", "SINGLES3", "SINGLES4", "SINGLES5", "SINGLES6", "SINGLES7",  "SINGLES8",  "SINGLES9",
      "SINGLES10","SINGLES11","SINGLES12","SINGLES13","SINGLES14","SINGLES15", "NOCOINC",   "RAW_SENT",
      "RAW_DROPPED","FLUSHED","58",       "59",       "60",       "61",        "62",        "63"};
  return index >= 0 && index < 64 ? names[index] : "?";
}

}  // namespace brn

#endif  // BRN_ENV_H
