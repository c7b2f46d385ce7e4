#pragma once

#include <array>
#include <cstdint>
#include <functional>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "udc_model.h"

class Vudc_tb_top;
class VerilatedContext;

namespace udc_tb {

// WIDTHS OF THE OBSERVATION PORTS
// Mirrors of the package constants that size the observation ports.
constexpr int kCores = 4;
constexpr int kBeatPix = 4;
constexpr int kInSampleBits = 12;
constexpr int kSampleBits = 13;
constexpr int kGroupBits = 9;
constexpr int kLineBits = 6;
constexpr int kQpBits = 5;
constexpr int kSizeBits = 8;
constexpr int kWidthBits = 4;
constexpr int kResidualBits = 14;
constexpr int kIchIndexBits = 5;
constexpr int kBpVectorBits = 5;

// REGISTER MAP
enum Reg : uint32_t {
  kRegId = 0x000,
  kRegVersion = 0x004,
  kRegCtrl = 0x008,
  kRegCommit = 0x00C,
  kRegStatus = 0x010,
  kRegIrqStatus = 0x014,
  kRegIrqEnable = 0x018,
  kRegPicSize = 0x020,
  kRegSliceSize = 0x024,
  kRegFormat = 0x028,
  kRegRate = 0x02C,
  kRegRcCtrl = 0x030,
  kRegQpTable0 = 0x040,
  kRegThresh0 = 0x050,
  kRegDrvChunk = 0x080,
  kRegDrvRate = 0x084,
  kRegDrvDelay = 0x088,
  kRegDrvMux = 0x08C,
  kRegDrvLatency = 0x090,
  kRegDrvBuffer = 0x094,
  kRegDrvLag = 0x098,
  kRegDrvDeal = 0x09C,
  kRegDrvSlice = 0x0A0,
  kRegFrameCount = 0x0C0,
  kRegFrameBytes = 0x0C4,
  kRegFrameBits = 0x0C8,
  kRegFrameStuff = 0x0CC,
  kRegQpHist0 = 0x100,
};

enum IrqBit : uint32_t {
  kIrqFraming = 1u << 0,
  kIrqUnderflow = 1u << 1,
  kIrqOverflow = 1u << 2,
  kIrqCfgError = 1u << 3,
  kIrqFrameDone = 1u << 4,
  kIrqCfgDone = 1u << 5,
};

constexpr uint32_t kCfgStateMask = 3;
constexpr uint32_t kCfgStateNone = 0;
constexpr uint32_t kCfgStateBusy = 1;
constexpr uint32_t kCfgStateValid = 2;
constexpr uint32_t kCfgStateError = 3;
constexpr int kStatusCodeShift = 8;
constexpr uint32_t kStatusReady = 1u << 16;
constexpr uint32_t kStatusSetsBusy = 3u << 17;  // SET0_BUSY and SET1_BUSY

struct RegWrite {
  uint32_t addr = 0;
  uint32_t data = 0;
};

// Pending register values of a configuration
std::vector<RegWrite> config_writes(const udc::Config& cfg);

// STIMULUS
struct InBeat {
  std::array<udc::Pixel, kBeatPix> pix{};
  bool user = false;
  bool last = false;
  int frame = 0;       // stimulus frame
  int line = 0;        // picture line, or -1 beyond the picture
  int beat = 0;        // beat of its line
  int gap_before = 0;  // idle cycles after the previous acceptance
  bool gated = false;  // waits until its frame is opened
};

struct OutBeat {
  uint64_t data = 0;
  uint8_t keep = 0;
  bool last = false;
  bool user = false;
  long cycle = 0;
};

struct RecGroup {
  long cycle = 0;
  int set_id = 0;
  bool frame_first = false;
  bool frame_last = false;
  bool slice_first = false;
  bool slice_last = false;
  bool line_first = false;
  bool line_last = false;
  bool first_line = false;
  int chroma_lines = 0;
  int group = 0;
  int line = 0;
  int last_pix = 0;
  int comp = 7;                     // components written back
  std::array<udc::Pixel, 3> pix{};  // [j][c]
};

struct CodedRec {
  long cycle = 0;
  bool frame_first = false;
  bool slice_first = false;
  int group = 0;
  int line = 0;
  int mode = 0;
  bool flat = false;
  int qp = 0;
  bool bp_use = false;
  bool bp_repeat = false;
  int bp_code = 0;
  std::array<int, 3> ich{};
  int present = 0;
  std::array<int, 3> width{};
  std::array<int, 3> prefix{};
  std::array<std::array<int, 3>, 3> value{};  // [c][j], raw field bits
  int size = 0;
};

// Ready patterns of the output link
struct SinkPattern {
  enum Mode { Always, Random, LineEnd, Long, Periodic };
  Mode mode = Always;
  double prob = 1.0;   // Random: chance of ready
  int stall = 0;       // LineEnd, Long: cycles
  int every = 0;       // LineEnd: every n-th line packet, Periodic: ready one cycle in n
  std::vector<int> packets;  // LineEnd: chosen packet numbers, Long: packet after which the stall starts
};

struct ApbResult {
  uint32_t data = 0;
  bool error = false;
  long access_cycle = 0;
  int wait = 0;
};

struct Violation {
  long cycle = 0;
  std::string what;
};

// DUT ENVIRONMENT
class Env {
 public:
  Env(const std::vector<std::string>& plusargs, unsigned seed);
  ~Env();

  void tick();
  void tick(int n) {
    for (int i = 0; i < n; ++i) tick();
  }
  long cycle() const { return cycle_; }

  // reset: rst_n low for the given cycles (asserted between edges)
  void assert_reset();
  void release_reset();
  void reset(int cycles);
  bool in_reset() const { return !rst_n_; }

  // register access, blocking
  ApbResult apb_write(uint32_t addr, uint32_t data, uint8_t strb = 0xF);
  ApbResult apb_read(uint32_t addr);
  ApbResult apb(bool write, uint32_t addr, uint32_t data, uint8_t strb);
  // first half of an access: the setup phase happens in the next tick
  void apb_begin(bool write, uint32_t addr, uint32_t data, uint8_t strb);
  // between_phases runs after the setup tick, before the access phase
  void apb_enable() { penable_ = true; }
  void apb_abort() { psel_ = penable_ = false; }
  ApbResult apb_finish(const std::function<void()>& between_phases = nullptr);

  // source
  void push(const InBeat& beat);
  void open_frame(int frame);
  void close_frames_from(int frame);
  bool source_idle() const { return pos_ >= queue_.size(); }
  size_t source_pos() const { return pos_; }
  const std::vector<InBeat>& queue() const { return queue_; }
  const std::vector<long>& accepted() const { return accept_; }
  void drop_pending();  // forget beats not yet accepted
  long stall_cycles() const { return stall_cycles_; }
  void reset_stall_count() { stall_cycles_ = 0; }
  bool source_stalled_now() const { return stalled_now_; }
  bool source_valid_now() const { return valid_now_; }
  long input_fire_cycle_of(size_t index) const { return index < accept_.size() ? accept_[index] : -1; }
  long input_offer_cycle_of(size_t index) const { return index < offer_.size() ? offer_[index] : -1; }
  bool tready_now() const { return tready_now_; }

  // sink and monitor
  void set_sink(const SinkPattern& pattern) { sink_ = pattern; }
  const std::vector<OutBeat>& beats() const { return beats_; }
  void clear_outputs();
  long out_packets() const { return out_packets_; }
  long out_bytes() const { return out_bytes_; }
  long sink_stall_start() const { return stall_start_; }  // first not-ready cycle of a chosen stall, -1 none

  // observation
  const std::array<std::vector<RecGroup>, kCores>& rec() const { return rec_; }
  const std::array<std::vector<CodedRec>, kCores>& coded() const { return coded_; }

  bool irq() const;
  long irq_first_cycle() const { return irq_first_; }
  bool irq_at(long cycle) const;  // irq as sampled in that cycle
  const std::vector<Violation>& violations() const { return violations_; }
  int sva_errors() const;  // failed checker assertions, from the first evaluation on

 private:
  void drive();
  void sample();
  void after_edge();
  void violation(const std::string& what);
  void set_tdata(const InBeat* beat);

  std::unique_ptr<VerilatedContext> ctx_;
  std::unique_ptr<Vudc_tb_top> top_;
  std::mt19937 rng_;
  long cycle_ = 0;
  bool rst_n_ = false;
  long irq_first_ = -1;
  bool irq_level_ = false;
  std::vector<long> irq_edges_;  // cycles in which irq differs from the cycle before

  // APB pins and result
  bool psel_ = false;
  bool penable_ = false;
  bool pwrite_ = false;
  uint32_t paddr_ = 0;
  uint32_t pwdata_ = 0;
  uint8_t pstrb_ = 0;
  bool apb_done_ = false;
  ApbResult apb_result_;

  // source state
  std::vector<InBeat> queue_;
  std::vector<long> accept_;
  std::vector<long> offer_;  // first cycle each beat was offered
  std::vector<bool> frame_open_;
  size_t pos_ = 0;
  long eligible_at_ = 0;  // cycle from which the next beat may be offered
  bool valid_now_ = false;
  bool tready_now_ = false;
  bool stalled_now_ = false;
  bool fired_in_ = false;
  long stall_cycles_ = 0;

  // sink state
  SinkPattern sink_;
  bool ready_now_ = true;
  long stall_until_ = -1;
  long stall_start_ = -1;
  long out_packets_ = 0;
  long out_bytes_ = 0;

  // monitor state
  std::vector<OutBeat> beats_;
  bool held_ = false;  // valid and not ready in the previous cycle
  OutBeat held_beat_;

  std::array<std::vector<RecGroup>, kCores> rec_;
  std::array<std::vector<CodedRec>, kCores> coded_;
  std::vector<Violation> violations_;
};

}  // namespace udc_tb
