#include "udc_tb_run.h"

#include <algorithm>
#include <climits>
#include <cmath>
#include <cstdio>
#include <fstream>
#include <functional>
#include <iomanip>
#include <limits>
#include <map>
#include <random>
#include <sstream>

#include "udc_tb_check.h"
#include "udc_tb_env.h"

namespace udc_tb {

namespace {

constexpr size_t kMaxMessages = 48;
constexpr int kResetCycles = 8;
constexpr int kDeriveTimeout = 20000;
constexpr long kProgressLimit = 200000;
constexpr long kTailCycles = 3000;
constexpr long kCycleLimit = 20000000;
// A run ends this many cycles after the first checker failure, because a checker that fails
// every cycle slows the simulation to a crawl and the run has failed already.
constexpr long kFailureTailCycles = 5000;

}  // namespace

void RunReport::fail(const std::string& msg) {
  if (failures.size() < kMaxMessages) failures.push_back(msg);
}

void RunReport::note(const std::string& msg) {
  if (notes.size() < kMaxMessages) notes.push_back(msg);
}

std::string hex(uint32_t value) {
  char text[16];
  std::snprintf(text, sizeof text, "0x%08x", value);
  return text;
}

// CONFIGURATION THROUGH THE REGISTERS
// Writes the pending registers, commits, waits for the derivation and checks
// its status and derived registers against the model.
bool program_config(Env& env, const udc::Config& cfg, const udc::ImplSupports& impl, RunReport& rep, int* latency) {
  for (const RegWrite& w : config_writes(cfg)) {
    const ApbResult r = env.apb_write(w.addr, w.data);
    if (r.error) rep.fail("pslverr on a write of " + hex(w.addr));
  }
  env.apb_write(kRegCommit, 1);
  uint32_t status = 0;
  int polls = 0;
  do {
    status = env.apb_read(kRegStatus).data;
    if (++polls > kDeriveTimeout) {
      rep.fail("derivation still busy after " + std::to_string(kDeriveTimeout) + " status reads");
      return false;
    }
  } while ((status & kCfgStateMask) == kCfgStateBusy);

  udc::Derived drv;
  const udc::Status expect = udc::derive(cfg, drv, impl);
  const int code = static_cast<int>((status >> kStatusCodeShift) & 0xf);
  if (code != static_cast<int>(expect)) {
    rep.fail("status code " + std::to_string(code) + ", model expects " + std::to_string(static_cast<int>(expect)) +
             " (" + udc::status_name(expect) + ")");
    return false;
  }
  if (expect != udc::Status::Ok) return false;
  if ((status & kCfgStateMask) != kCfgStateValid || !(status & kStatusReady)) {
    rep.fail("valid derivation leaves STATUS " + hex(status));
    return false;
  }

  const udc::DerivedRegs regs = udc::derived_registers(drv);
  const std::pair<uint32_t, uint32_t> expected[] = {
      {kRegDrvChunk, regs.chunk},   {kRegDrvRate, regs.rate},   {kRegDrvDelay, regs.delay},
      {kRegDrvMux, regs.mux},       {kRegDrvLatency, regs.latency}, {kRegDrvBuffer, regs.buffer},
      {kRegDrvLag, regs.lag},       {kRegDrvDeal, regs.deal},   {kRegDrvSlice, regs.slice}};
  bool ok = true;
  for (const auto& e : expected) {
    const uint32_t got = env.apb_read(e.first).data;
    if (got != e.second) {
      rep.fail("derived register " + hex(e.first) + " reads " + hex(got) + ", model " + hex(e.second));
      ok = false;
    }
    if (e.first == kRegDrvLatency && latency) *latency = static_cast<int>(got & 0xfff);
  }
  return ok;
}

namespace {

struct FramePlan {
  udc::Config cfg;        // set the frame takes
  bool coded = false;     // an output frame is expected
  bool aborted = false;   // reset before its output was complete
  udc::Picture input;     // picture the stimulus carries
  udc::Picture expected;  // after framing-error padding
  int latency = -1;       // D read from the registers
  size_t first_index = 0; // queue index of its first beat
  bool opened = false;
  bool has_fault = false;
};

class Runner {
 public:
  Runner(const RunSpec& run, const Settings& settings, Corpus& corpus, unsigned seed)
      : run_(run), settings_(settings), corpus_(corpus), env_(settings.plusargs, seed), rng_(seed ^ 0x5a5a) {
    rep_.label = run.label;
  }

  RunReport go();

 private:
  void plan_frames();
  void push_frame(int f);
  void open_ready_frames();
  void do_actions();
  void finish();
  void check_start_hold(const std::vector<ExpectedFrame>& expected);
  void report_joins();
  void check_qp_level(const std::vector<ExpectedFrame>& expected);
  long expected_bytes() const;
  size_t last_used_index(size_t f) const;

  const RunSpec& run_;
  const Settings& settings_;
  Corpus& corpus_;
  Env env_;
  std::mt19937 rng_;
  RunReport rep_;
  std::vector<FramePlan> plan_;
  std::vector<bool> action_done_;
  std::vector<int> cfg_latency_;
  int next_open_ = 0;
  bool line_started_ = false;
  int reset_frame_ = -1;
  int sva_seen_ = 0;
  size_t out_base_ = 0;
};

// EXPECTED SETS AND PICTURES
void Runner::plan_frames() {
  plan_.resize(run_.frames.size());
  cfg_latency_.assign(run_.configs.size(), -1);
  bool have_ready = false;
  udc::Config ready;
  auto commit = [&](const udc::Config& c) {
    udc::Derived drv;
    const udc::Status status = udc::derive(c, drv, settings_.impl);
    if (status == udc::Status::Ok) {
      ready = c;
      have_ready = true;
    } else {
      // runs code frames; rejected sets belong in the validation procedure
      rep_.fail("case error: a configuration of the run is rejected by the model with code " +
                std::to_string(static_cast<int>(status)) + " (" + udc::status_name(status) + ")");
    }
  };
  for (size_t f = 0; f < run_.frames.size(); ++f) {
    const FrameSpec& fs = run_.frames[f];
    bool after_reset = false;
    for (const Action& a : run_.actions)
      if (a.kind == Action::Reset && a.frame == static_cast<int>(f) - 1) after_reset = true;
    if (after_reset) have_ready = false;
    if (fs.commit_before) commit(run_.configs[static_cast<size_t>(fs.cfg)]);
    FramePlan& p = plan_[f];
    const udc::Config& stim = run_.configs[static_cast<size_t>(fs.cfg)];
    p.cfg = have_ready ? ready : stim;
    p.coded = have_ready && ready.enable;
    const Image& img = corpus_.image(fs.image);
    p.input = make_picture(img, stim.pic_width, stim.pic_height, stim.bpc);
    const Fault& fault = fs.fault;
    const int beats_per_line = stim.pic_width / kBeatPix;
    p.has_fault = fault.kind != Fault::None;
    switch (fault.kind) {
      case Fault::None:
      case Fault::ExtraLines: p.expected = p.input; break;
      case Fault::ShortLine: p.expected = padded_picture(stim, p.input, fault.line, kBeatPix * fault.beats); break;
      case Fault::LongLine: p.expected = padded_picture(stim, p.input, fault.line + 1, 0); break;
      case Fault::EarlyUser:
        p.expected = padded_picture(stim, p.input, fault.line, kBeatPix * std::min(fault.beats, beats_per_line));
        break;
    }
    for (const Action& a : run_.actions)
      if (a.kind == Action::Commit && !a.rejected && a.frame == static_cast<int>(f))
        commit(run_.configs[static_cast<size_t>(a.cfg)]);
  }
}

// STIMULUS OF ONE FRAME
void Runner::push_frame(int f) {
  const FrameSpec& fs = run_.frames[static_cast<size_t>(f)];
  const udc::Config& cfg = run_.configs[static_cast<size_t>(fs.cfg)];
  FramePlan& p = plan_[static_cast<size_t>(f)];
  p.first_index = env_.queue().size();
  const int per_line = cfg.pic_width / kBeatPix;
  const Fault& fault = fs.fault;
  auto idle = [&](bool line_start) {
    switch (run_.source.mode) {
      case SourceSpec::Full: return 0;
      case SourceSpec::Gap: return line_start && line_started_ ? run_.source.gap : 0;
      case SourceSpec::Random:
        return std::uniform_real_distribution<double>(0, 1)(rng_) < run_.source.prob
                   ? std::uniform_int_distribution<int>(1, std::max(1, run_.source.max))(rng_)
                   : 0;
    }
    return 0;
  };
  const int lines = cfg.pic_height + (fault.kind == Fault::ExtraLines ? fault.count : 0);
  const uint32_t upper_mask = 0xfffu & ~((1u << cfg.bpc) - 1);
  for (int y = 0; y < lines; ++y) {
    int count = per_line;
    if (fault.kind == Fault::ShortLine && y == fault.line) count = fault.beats;
    if (fault.kind == Fault::LongLine && y == fault.line) count = per_line + fault.beats;
    if (fault.kind == Fault::EarlyUser && y == fault.line) count = fault.beats;
    for (int b = 0; b < count; ++b) {
      InBeat beat;
      beat.frame = f;
      beat.line = y < cfg.pic_height ? y : -1;
      beat.beat = b;
      beat.user = y == 0 && b == 0;
      beat.last = b == count - 1 && !(fault.kind == Fault::EarlyUser && y == fault.line);
      beat.gated = beat.user;
      beat.gap_before = fs.source_gap >= 0 ? (b == 0 && y > 0 ? fs.source_gap : 0) : idle(b == 0);
      const int sy = std::min(y, cfg.pic_height - 1);
      const udc::LineCarry carry = udc::line_carry(cfg, sy);
      for (int px = 0; px < kBeatPix; ++px) {
        const int sx = std::min(kBeatPix * b + px, cfg.pic_width - 1);
        for (int c = 0; c < udc::kNumComp; ++c) {
          // bits above bpc and chroma fields the format does not read carry noise
          const bool read = c == 0 || cfg.chroma == udc::kChroma444 ||
                            (px % 2 == 0 && (c == 1 ? carry.cb : carry.cr));
          const uint32_t noise = static_cast<uint32_t>(rng_()) & (read ? upper_mask : 0xfffu);
          beat.pix[static_cast<size_t>(px)][static_cast<size_t>(c)] =
              static_cast<int>(read ? (p.input.at(sx, sy, c) | noise) : noise);
        }
      }
      env_.push(beat);
      line_started_ = true;
    }
    if (fault.kind == Fault::EarlyUser && y == fault.line) break;
  }
}

// FRAME GATES AND COMMITS
void Runner::open_ready_frames() {
  while (next_open_ < static_cast<int>(plan_.size())) {
    const int f = next_open_;
    const FrameSpec& fs = run_.frames[static_cast<size_t>(f)];
    if (fs.commit_before) {
      // the previous frame must have taken its set before the next commit
      if (f > 0 && reset_frame_ != f - 1 && env_.input_fire_cycle_of(plan_[static_cast<size_t>(f - 1)].first_index) < 0)
        return;
      int latency = -1;
      program_config(env_, run_.configs[static_cast<size_t>(fs.cfg)], settings_.impl, rep_, &latency);
      cfg_latency_[static_cast<size_t>(fs.cfg)] = latency;
    }
    env_.open_frame(f);
    plan_[static_cast<size_t>(f)].opened = true;
    ++next_open_;
  }
}

void Runner::do_actions() {
  for (size_t i = 0; i < run_.actions.size(); ++i) {
    if (action_done_[i]) continue;
    const Action& a = run_.actions[i];
    if (a.frame >= static_cast<int>(plan_.size())) continue;
    // trigger once the first beat of the chosen line is taken
    const auto& q = env_.queue();
    size_t at = plan_[static_cast<size_t>(a.frame)].first_index;
    while (at < q.size() && !(q[at].frame == a.frame && q[at].line == a.line && q[at].beat == 0)) ++at;
    if (at >= q.size() || env_.input_fire_cycle_of(at) < 0) continue;
    action_done_[i] = true;
    if (a.kind == Action::Write) {
      for (const RegWrite& w : config_writes(run_.configs[static_cast<size_t>(a.cfg)])) {
        const ApbResult r = env_.apb_write(w.addr, w.data);
        if (r.error) rep_.fail("pslverr on a write of " + hex(w.addr));
      }
      continue;
    }
    if (a.kind == Action::Commit && a.rejected) {
      udc::Derived drv;
      if (udc::derive(run_.configs[static_cast<size_t>(a.cfg)], drv, settings_.impl) == udc::Status::Ok)
        rep_.fail("case error: a set committed as rejected is valid in the model");
      program_config(env_, run_.configs[static_cast<size_t>(a.cfg)], settings_.impl, rep_, nullptr);
      continue;
    }
    if (a.kind == Action::Commit) {
      int latency = -1;
      program_config(env_, run_.configs[static_cast<size_t>(a.cfg)], settings_.impl, rep_, &latency);
      cfg_latency_[static_cast<size_t>(a.cfg)] = latency;
      continue;
    }

    // reset in the middle of the traffic: everything in flight is dropped
    env_.assert_reset();
    env_.tick(kResetCycles);
    env_.drop_pending();
    env_.close_frames_from(a.frame + 1);
    env_.clear_outputs();
    out_base_ = 0;
    for (int f = 0; f <= a.frame; ++f) plan_[static_cast<size_t>(f)].aborted = true;
    env_.release_reset();
    reset_frame_ = a.frame;
    line_started_ = false;
    next_open_ = a.frame + 1;
    for (int f = a.frame + 1; f < static_cast<int>(plan_.size()); ++f) push_frame(f);
  }
}

long Runner::expected_bytes() const {
  long total = 0;
  for (const FramePlan& p : plan_) {
    if (!p.coded || p.aborted) continue;
    udc::Derived drv;
    udc::derive(p.cfg, drv, settings_.impl);
    total += udc::kHeaderBytes + static_cast<long>(p.cfg.pic_height) * drv.m * drv.chunk_size;
  }
  return total;
}

// THE RUN
RunReport Runner::go() {
  try {
    plan_frames();
  } catch (const std::exception& err) {
    rep_.fail(err.what());
    return rep_;
  }
  action_done_.assign(run_.actions.size(), false);
  env_.set_sink(run_.sink);
  env_.reset(kResetCycles);
  env_.tick(2);
  // irq marks the first cycle of an unexpected event
  uint32_t watch = (kIrqUnderflow | kIrqOverflow) & ~run_.irq_required & ~run_.irq_allowed;
  if (run_.watch_underflow) watch = kIrqUnderflow;
  env_.apb_write(kRegIrqEnable, watch);
  for (int f = 0; f < static_cast<int>(plan_.size()); ++f) push_frame(f);

  long last_progress = env_.cycle();
  size_t last_beats = 0;
  size_t last_pos = 0;
  long reached_at = -1;
  long expected_total = expected_bytes();
  int expected_for_reset = reset_frame_;
  const long limit = kProgressLimit + 4L * run_.sink.stall;
  long first_failure = -1;
  try {
    for (;;) {
      open_ready_frames();
      do_actions();
      env_.tick();
      if (env_.sva_errors() > sva_seen_) {
        if (sva_seen_ == 0) {
          rep_.fail("first RTL checker assertion failure seen by cycle " + std::to_string(env_.cycle() - 1));
          first_failure = env_.cycle();
        }
        sva_seen_ = env_.sva_errors();
      }
      if (first_failure >= 0 && env_.cycle() - first_failure > kFailureTailCycles) break;
      if (env_.beats().size() != last_beats || env_.source_pos() != last_pos) {
        last_beats = env_.beats().size();
        last_pos = env_.source_pos();
        last_progress = env_.cycle();
      }
      const long bytes = env_.out_bytes();
      if (reset_frame_ != expected_for_reset) {
        expected_total = expected_bytes();
        expected_for_reset = reset_frame_;
      }
      const bool all_in = env_.source_idle() && next_open_ >= static_cast<int>(plan_.size());
      if (all_in && bytes >= expected_total && reached_at < 0) reached_at = env_.cycle();
      if (reached_at >= 0 && env_.cycle() - reached_at > kTailCycles) break;
      if (env_.cycle() - last_progress > limit) {
        rep_.fail("no progress for " + std::to_string(limit) + " cycles: " + std::to_string(env_.source_pos()) + " of " +
                  std::to_string(env_.queue().size()) + " input beats taken, " + std::to_string(bytes) + " of " +
                  std::to_string(expected_total) + " output bytes");
        break;
      }
      if (env_.cycle() > kCycleLimit) {
        rep_.fail("cycle limit reached");
        break;
      }
    }
  } catch (const std::exception& err) {
    rep_.fail(std::string("harness: ") + err.what());
  }
  rep_.cycles = env_.cycle();
  if (env_.sva_errors() > 0)
    rep_.fail(std::to_string(env_.sva_errors()) + " RTL checker assertions failed in the run (the log names each)");
  finish();
  return rep_;
}

// Queue index of the last beat that belongs to the frame's input; later beats
// of a broken frame are dropped by the block.
size_t Runner::last_used_index(size_t f) const {
  const auto& q = env_.queue();
  const Fault& fault = run_.frames[f].fault;
  const int per_line = run_.configs[static_cast<size_t>(run_.frames[f].cfg)].pic_width / kBeatPix;
  size_t last = plan_[f].first_index;
  for (size_t i = plan_[f].first_index; i < q.size() && q[i].frame == static_cast<int>(f); ++i) {
    const InBeat& b = q[i];
    if (b.line < 0) break;
    if (fault.kind == Fault::ShortLine && b.line > fault.line) break;
    if (fault.kind == Fault::LongLine && (b.line > fault.line || b.beat >= per_line)) break;
    last = i;
  }
  return last;
}

// CHECKS AFTER THE RUN
void Runner::finish() {
  for (const Violation& v : env_.violations()) rep_.fail("cycle " + std::to_string(v.cycle) + ": " + v.what);

  // frames the output must hold, in order
  std::vector<ExpectedFrame> expected;
  for (size_t f = 0; f < plan_.size(); ++f) {
    const FramePlan& p = plan_[f];
    if (!p.coded || p.aborted) continue;
    ExpectedFrame e;
    e.index = static_cast<int>(f);
    e.image = run_.frames[f].image;
    e.cfg = p.cfg;
    e.picture = p.expected;
    e.has_fault = p.has_fault;
    int cfg_index = run_.frames[f].cfg;
    e.latency = cfg_latency_[static_cast<size_t>(cfg_index)];
    if (e.latency < 0)
      for (int c = cfg_index; c >= 0 && e.latency < 0; --c) e.latency = cfg_latency_[static_cast<size_t>(c)];
    // acceptance cycle of every beat of the picture
    const udc::Config& stim = run_.configs[static_cast<size_t>(run_.frames[f].cfg)];
    const int per_line = stim.pic_width / kBeatPix;
    e.accept.assign(static_cast<size_t>(stim.pic_height), std::vector<long>(static_cast<size_t>(per_line), -1));
    const auto& q = env_.queue();
    const size_t used = last_used_index(f);
    for (size_t i = p.first_index; i <= used && i < q.size(); ++i) {
      if (q[i].line < 0 || q[i].beat >= per_line) continue;
      e.accept[static_cast<size_t>(q[i].line)][static_cast<size_t>(q[i].beat)] = env_.accepted()[i];
    }
    if (p.cfg.chroma == udc::kChroma444) {
      rep_.ich_frames += p.cfg.ich_en ? 1 : 0;
      rep_.bp_frames += p.cfg.bp_en ? 1 : 0;
    }
    expected.push_back(e);
  }
  check_start_hold(expected);

  // input span of every frame, for reproducing a failure
  const auto& q = env_.queue();
  for (size_t f = 0; f < plan_.size(); ++f) {
    long first = -1;
    long last = -1;
    for (size_t i = plan_[f].first_index; i < q.size() && q[i].frame == static_cast<int>(f); ++i) {
      if (env_.accepted()[i] < 0) continue;
      if (first < 0) first = env_.accepted()[i];
      last = env_.accepted()[i];
    }
    const udc::Config& c = plan_[f].cfg;
    const char* const chroma_names[] = {"4:4:4", "4:2:2", "4:2:0", "reserved"};
    std::printf("  frame %zu (%s): %dx%d L %d h %d bpc %d %s %s%s%s bpp16 %d gap %d, input taken in cycles %ld to %ld, %s\n",
                f, run_.frames[f].image.c_str(), c.pic_width, c.pic_height, c.slice_width, c.slice_height, c.bpc,
                c.ycbcr ? "YCbCr" : "RGB", chroma_names[c.chroma & 3], c.ich_en ? " ICH" : "", c.bp_en ? " BP" : "",
                c.bpp16, c.gap, first, last, plan_[f].aborted ? "aborted by reset" : plan_[f].coded ? "coded" : "dropped");
  }

  CheckOptions opt;
  opt.check_latency = run_.check_latency;
  opt.measure_latency = run_.check_latency || run_.measure_timeline;
  opt.measure_psnr = run_.measure_psnr;
  opt.psnr_target = run_.psnr_target;
  opt.bp_targets = run_.bp_targets;
  opt.expect_fullness = run_.expect_fullness;
  opt.measure_first_groups = run_.measure_first_groups;
  opt.impl = settings_.impl;
  opt.out_dir = settings_.out_dir;
  opt.ffmpeg = settings_.ffmpeg;
  opt.tag = run_.label;
  check_output(expected, env_.beats(), env_.rec(), env_.coded(), opt, rep_);
  for (udc::Mode mode : run_.require_modes)
    if (rep_.modes[static_cast<size_t>(mode)] == 0)
      rep_.fail(std::string("no ") + udc::mode_name(mode) + " group was decoded, so the run does not exercise its point");
  for (size_t f = 0; f < plan_.size(); ++f) {
    rep_.start_accept.push_back(env_.input_fire_cycle_of(plan_[f].first_index));
    rep_.start_offer.push_back(env_.input_offer_cycle_of(plan_[f].first_index));
    rep_.frame_d.push_back(cfg_latency_[static_cast<size_t>(run_.frames[f].cfg)]);
  }

  // timeline of the output, relative to the first input beat of the run
  long origin = -1;
  for (const FramePlan& p : plan_)
    if (!p.aborted && origin < 0) origin = env_.input_fire_cycle_of(p.first_index);
  uint64_t hash = 1469598103934665603ull;
  for (const OutBeat& b : env_.beats()) {
    const uint64_t items[3] = {static_cast<uint64_t>(b.cycle - origin), b.keep, b.last ? 1u : 0u};
    for (uint64_t item : items) {
      hash ^= item;
      hash *= 1099511628211ull;
    }
  }
  rep_.timeline_hash = hash;
  if (run_.measure_timeline) {
    std::string file = run_.label.empty() ? "timeline.txt" : "timeline_" + run_.label + ".txt";
    std::replace(file.begin(), file.end(), '/', '_');
    std::ofstream tl(settings_.out_dir + "/" + file);
    for (const OutBeat& b : env_.beats()) tl << (b.cycle - origin) << (b.last ? " last" : "") << "\n";
  }
  rep_.timeline_beats = static_cast<long>(env_.beats().size());
  rep_.stall_start = env_.sink_stall_start();
  if (run_.watch_underflow) rep_.underflow_cycle = env_.irq_first_cycle();
  if (run_.measure_joins) report_joins();
  if (run_.check_qp_level) check_qp_level(expected);
  else if (run_.expect_qp_share > 0) rep_.fail("qp_share is set without check qp_level");
  rep_.stall_cycles = env_.stall_cycles();
  if (run_.expect_stall >= 0 && rep_.stall_cycles != run_.expect_stall)
    rep_.fail("input stalled for " + std::to_string(rep_.stall_cycles) + " cycles, expected " +
              std::to_string(run_.expect_stall));
  if (run_.expect_stall_max >= 0) {
    const std::string stalled = "input stalled for " + std::to_string(rep_.stall_cycles) + " cycles, at most " +
                                std::to_string(run_.expect_stall_max) + " expected";
    rep_.note(stalled);
    if (rep_.stall_cycles > run_.expect_stall_max) rep_.fail(stalled);
  }

  // sticky events and frame statistics
  try {
    const uint32_t irq = env_.apb_read(kRegIrqStatus).data;
    uint32_t required = run_.irq_required;
    uint32_t allowed = run_.irq_allowed | run_.irq_required | kIrqCfgDone | kIrqFrameDone | kIrqCfgError;
    bool any_fault = false;
    for (const FrameSpec& fs : run_.frames) any_fault = any_fault || fs.fault.kind != Fault::None;
    if (any_fault) required |= kIrqFraming;
    if (!expected.empty()) required |= kIrqFrameDone;
    allowed |= required;
    if ((irq & required) != required) rep_.fail("IRQ_STATUS " + hex(irq) + " misses required bits " + hex(required));
    if (irq & ~allowed & 0x3fu)
      rep_.fail("IRQ_STATUS " + hex(irq) + " has unexpected bits " + hex(irq & ~allowed) +
                (env_.irq_first_cycle() >= 0 ? ", first raised by cycle " + std::to_string(env_.irq_first_cycle()) : ""));
    if (!expected.empty()) check_statistics(env_, expected, rep_);
  } catch (const std::exception& err) {
    rep_.fail(std::string("harness: ") + err.what());
  }
}

}  // namespace

// START OF FRAME HOLD
// A frame whose set has a smaller D than the previous frame's starts no earlier
// than D_prev - D cycles after the previous frame's last input beat. After a
// framing error the hold counts from the end of the padding, which the ports do
// not show, so here the last beat the broken frame used gives a lower bound and
// a reference run gives the exact cycle (see the case's hold_reference).
void Runner::check_start_hold(const std::vector<ExpectedFrame>& expected) {
  for (size_t i = 1; i < expected.size(); ++i) {
    const ExpectedFrame& prev = expected[i - 1];
    const ExpectedFrame& next = expected[i];
    if (next.index != prev.index + 1 || reset_frame_ >= prev.index) continue;
    if (prev.latency <= 0 || next.latency <= 0) continue;
    const size_t prev_f = static_cast<size_t>(prev.index);
    const size_t next_f = static_cast<size_t>(next.index);
    const long last_beat = env_.input_fire_cycle_of(last_used_index(prev_f));
    const long start = env_.input_fire_cycle_of(plan_[next_f].first_index);
    const long offered = env_.input_offer_cycle_of(plan_[next_f].first_index);
    if (last_beat < 0 || start < 0) continue;
    const long hold = std::max(0, prev.latency - next.latency);
    const long earliest = last_beat + hold;
    std::ostringstream os;
    os << "frame " << next.index << " start: D " << prev.latency << " -> " << next.latency << ", previous frame's "
       << (prev.has_fault ? "last used beat" : "last beat") << " at cycle " << last_beat
       << ", start of frame offered at " << offered << ", accepted at " << start << " (" << (start - last_beat)
       << " cycles after, hold " << hold << ")";
    if (hold == 0) continue;
    rep_.note(os.str());
    if (start < earliest)
      rep_.fail(os.str() + ": accepted before cycle " + std::to_string(earliest));
    else if (run_.check_start_hold && !prev.has_fault && offered >= 0 && offered <= earliest && start != earliest)
      rep_.fail(os.str() + ": expected exactly cycle " + std::to_string(earliest));
  }
}

// FRAME JOINS
// The last reconstruction a core writes for one frame and the first it writes
// for the next, with the input beats around the start of frame.
void Runner::report_joins() {
  const auto& q = env_.queue();
  for (size_t f = 1; f < plan_.size(); ++f) {
    const long last = env_.input_fire_cycle_of(last_used_index(f - 1));
    const long offered = env_.input_offer_cycle_of(plan_[f].first_index);
    const long taken = env_.input_fire_cycle_of(plan_[f].first_index);
    if (last < 0 || taken < 0 || plan_[f].first_index >= q.size()) continue;
    rep_.note("input: frame " + std::to_string(f - 1) + " last beat taken at cycle " + std::to_string(last) +
              ", frame " + std::to_string(f) + " start of frame offered at " + std::to_string(offered) +
              " and taken at " + std::to_string(taken) + " (" + std::to_string(taken - last - 1) + " idle cycles)");
  }
  long closest = LONG_MAX;
  for (int c = 0; c < kCores; ++c) {
    const std::vector<RecGroup>& rec = env_.rec()[static_cast<size_t>(c)];
    int frame = 0;
    for (size_t i = 0; i + 1 < rec.size(); ++i) {
      if (!rec[i].frame_last) continue;
      const RecGroup& end = rec[i];
      const RecGroup& next = rec[i + 1];
      const long gap = next.cycle - end.cycle;
      std::ostringstream os;
      os << "core " << c << ": frame " << frame << " ends with line " << end.line << " group " << end.group
         << " (components " << end.comp << ", set " << end.set_id << ") written back at cycle " << end.cycle
         << ", the next frame's line " << next.line << " group " << next.group << " (components " << next.comp
         << ", set " << next.set_id << ") at " << next.cycle << ", " << gap << " cycles later";
      rep_.note(os.str());
      closest = std::min(closest, gap);
      ++frame;
    }
  }
  if (run_.expect_join > 0 && closest > run_.expect_join)
    rep_.fail("no core wrote a new frame's first group within " + std::to_string(run_.expect_join) +
              " cycles of the previous frame's last group (closest " +
              (closest == LONG_MAX ? std::string("none") : std::to_string(closest)) +
              "), so the run does not exercise the frame change");
}

// QP LEVEL OF A UNIFORM TABLE
// Groups whose QP comes from the table alone (not flat, not on a slice's first
// line) start at the table's value and the guard can only raise them. The
// point reaches its level when some of them sit exactly at it in the model's
// trace, none below, and the block's QP_HIST shows the same count at the level.
void Runner::check_qp_level(const std::vector<ExpectedFrame>& expected) {
  for (size_t i = 0; i < expected.size(); ++i) {
    const ExpectedFrame& e = expected[i];
    const std::string tag = "frame " + std::to_string(e.index) + " (" + e.image + "): ";
    const auto& table = e.cfg.qp_table;
    if (std::adjacent_find(table.begin(), table.end(), std::not_equal_to<int>()) != table.end()) {
      rep_.fail(tag + "QP level check on a table that is not uniform");
      continue;
    }
    const int qp_max = 2 * (e.cfg.bpc - 1);
    const int level = std::min(table[0], qp_max);
    const udc::EncodeResult enc = udc::encode(e.cfg, e.picture, settings_.impl);
    long set_by_table = 0;
    long at = 0;
    long below = 0;
    long above = 0;
    for (const udc::SliceResult& s : enc.slices) {
      for (const udc::GroupTrace& tr : s.groups) {
        if (tr.flat || tr.tag.line == 0) continue;
        ++set_by_table;
        if (tr.qp == level) ++at;
        else if (tr.qp < level) ++below;
        else ++above;
      }
    }
    const double share = set_by_table ? 100.0 * static_cast<double>(at) / static_cast<double>(set_by_table) : 0.0;
    std::ostringstream os;
    os << tag << "QP level " << level << ": " << at << " of " << set_by_table << " groups set by the table ("
       << std::fixed << std::setprecision(1) << share << "%) are at the level, " << below << " below, " << above
       << " above";
    if (i + 1 == expected.size()) {
      long hist_below = 0;
      long model_below = 0;
      uint32_t hist_at = 0;
      for (int q = 0; q < udc::kNumQp; ++q) {
        const uint32_t got = env_.apb_read(kRegQpHist0 + 4u * static_cast<uint32_t>(q)).data;
        if (q == level) hist_at = got;
        if (q < level) {
          hist_below += got;
          model_below += enc.qp_hist[static_cast<size_t>(q)];
        }
      }
      os << "; QP_HIST" << level << " " << hist_at << " (model " << enc.qp_hist[static_cast<size_t>(level)]
         << "), " << hist_below << " groups below the level (model " << model_below << ", flat or first line)";
      if (hist_at == 0 || hist_at != static_cast<uint32_t>(enc.qp_hist[static_cast<size_t>(level)]) ||
          hist_below != model_below)
        rep_.fail(os.str() + ": the block's QP statistics do not show the level");
    }
    rep_.note(os.str());
    if (set_by_table == 0 || at == 0 || below > 0)
      rep_.fail(os.str() + ": the point does not reach its QP level");
    if (run_.expect_qp_share > 0 && share < run_.expect_qp_share)
      rep_.fail(os.str() + ": the share is below the required " + std::to_string(run_.expect_qp_share) + "%");
  }
}

RunReport execute_run(const RunSpec& run, const Settings& settings, Corpus& corpus, unsigned seed) {
  Runner runner(run, settings, corpus, seed);
  return runner.go();
}

}  // namespace udc_tb
