#include "udc_tb_env.h"

#include <algorithm>
#include <cstdio>
#include <sstream>
#include <stdexcept>

#include "Vudc_tb_top.h"
#include "verilated.h"

namespace udc_tb {

namespace {

constexpr int kApbTimeout = 64;
constexpr size_t kMaxViolations = 50;

template <typename T>
uint64_t field(const T& value, int lsb, int width) {
  const uint64_t mask = width >= 64 ? ~0ull : ((1ull << width) - 1);
  return (static_cast<uint64_t>(value) >> lsb) & mask;
}

template <std::size_t N>
uint64_t field(const VlWide<N>& value, int lsb, int width) {
  uint64_t out = 0;
  for (int b = 0; b < width; ++b) {
    const int bit = lsb + b;
    if ((value[static_cast<size_t>(bit / 32)] >> (bit % 32)) & 1u) out |= 1ull << b;
  }
  return out;
}

}  // namespace

// REGISTER VALUES
std::vector<RegWrite> config_writes(const udc::Config& cfg) {
  std::vector<RegWrite> w;
  w.push_back({kRegCtrl, static_cast<uint32_t>((cfg.enable ? 1 : 0) | (cfg.ich_en ? 2 : 0) | (cfg.bp_en ? 4 : 0))});
  w.push_back({kRegPicSize, static_cast<uint32_t>((cfg.pic_width & 0x1fff) | ((cfg.pic_height & 0xffff) << 16))});
  w.push_back(
      {kRegSliceSize, static_cast<uint32_t>((cfg.slice_width & 0x7ff) | ((cfg.slice_height & 0x7f) << 16))});
  w.push_back({kRegFormat, static_cast<uint32_t>((cfg.bpc & 0xf) | ((cfg.chroma & 3) << 4) | (cfg.ycbcr ? 0x100 : 0))});
  w.push_back({kRegRate, static_cast<uint32_t>((cfg.bpp16 & 0xff) | ((cfg.gap & 0xffff) << 16))});
  w.push_back({kRegRcCtrl, static_cast<uint32_t>((cfg.flat_qp & 0x1f) | ((cfg.first_line_offset & 0x1f) << 8) |
                                                 ((cfg.flat_threshold & 0xff) << 16))});
  for (int r = 0; r < 4; ++r) {
    uint32_t v = 0;
    for (int j = 0; j < 4; ++j) v |= static_cast<uint32_t>(cfg.qp_table[4 * r + j] & 0x1f) << (8 * j);
    w.push_back({kRegQpTable0 + 4u * r, v});
  }
  for (int r = 0; r < 4; ++r) {
    uint32_t v = 0;
    for (int j = 0; j < 4 && 4 * r + j < udc::kNumThresholds; ++j)
      v |= static_cast<uint32_t>(cfg.thresh_frac[4 * r + j] & 0xff) << (8 * j);
    w.push_back({kRegThresh0 + 4u * r, v});
  }
  return w;
}

// CONSTRUCTION
Env::Env(const std::vector<std::string>& plusargs, unsigned seed) : ctx_(new VerilatedContext), rng_(seed) {
  std::vector<const char*> argv = {"udc_tb"};
  for (const std::string& arg : plusargs) argv.push_back(arg.c_str());
  ctx_->commandArgs(static_cast<int>(argv.size()), argv.data());
  ctx_->fatalOnError(false);
  ctx_->errorLimit(1000000);
  // +verilator+rand+reset+0 or +1 starts every flop and RAM word at zeros or ones.
  int initial_state = 2;
  const std::string reset_arg = "+verilator+rand+reset+";
  for (const std::string& arg : plusargs) {
    if (arg.rfind(reset_arg, 0) == 0) initial_state = std::stoi(arg.substr(reset_arg.size()));
  }
  ctx_->randReset(initial_state);
  ctx_->randSeed(static_cast<int>(seed % 1000000 + 1));
  top_.reset(new Vudc_tb_top(ctx_.get()));
  // Reset is low from the first evaluation, whose initial edges apply the
  // asynchronous reset before the first clock, as an X-to-0 edge would.
  top_->clk = 0;
  top_->rst_n = 0;
  top_->psel = 0;
  top_->penable = 0;
  top_->s_axis_tvalid = 0;
  top_->m_axis_tready = 0;
  top_->eval();
}

Env::~Env() {
  top_->final();
}

bool Env::irq() const { return top_->irq != 0; }

int Env::sva_errors() const { return ctx_->errorCount(); }

bool Env::irq_at(long cycle) const {
  const auto after = std::upper_bound(irq_edges_.begin(), irq_edges_.end(), cycle);
  return (after - irq_edges_.begin()) % 2 == 1;
}

void Env::violation(const std::string& what) {
  if (violations_.size() < kMaxViolations) violations_.push_back({cycle_, what});
}

// RESET
void Env::assert_reset() {
  rst_n_ = false;
  top_->rst_n = 0;
  top_->eval();
}

void Env::release_reset() { rst_n_ = true; }

void Env::reset(int cycles) {
  assert_reset();
  tick(cycles);
  release_reset();
}

// ONE CLOCK CYCLE
void Env::tick() {
  drive();
  top_->clk = 0;
  top_->eval();
  ctx_->timeInc(1);
  sample();
  top_->clk = 1;
  top_->eval();
  ctx_->timeInc(1);
  after_edge();
  ++cycle_;
}

void Env::set_tdata(const InBeat* beat) {
  for (int w = 0; w < 5; ++w) top_->s_axis_tdata[w] = beat ? 0 : static_cast<uint32_t>(rng_());
  if (!beat) return;
  for (int p = 0; p < kBeatPix; ++p) {
    for (int c = 0; c < udc::kNumComp; ++c) {
      const uint32_t v = static_cast<uint32_t>(beat->pix[p][c]) & 0xfffu;
      const int lsb = 36 * p + 12 * c;
      for (int b = 0; b < kInSampleBits; ++b)
        if ((v >> b) & 1u) top_->s_axis_tdata[(lsb + b) / 32] |= 1u << ((lsb + b) % 32);
    }
  }
}

void Env::drive() {
  top_->rst_n = rst_n_ ? 1 : 0;

  // APB
  top_->psel = psel_;
  top_->penable = penable_;
  top_->pwrite = pwrite_;
  top_->paddr = paddr_ & 0xfff;
  top_->pwdata = psel_ ? pwdata_ : static_cast<uint32_t>(rng_());
  top_->pstrb = pwrite_ ? pstrb_ : 0;
  top_->pprot = static_cast<uint8_t>(rng_() & 7);

  // source: a beat stays offered until it is taken
  const InBeat* beat = nullptr;
  if (pos_ < queue_.size() && cycle_ >= eligible_at_) {
    const InBeat& next = queue_[pos_];
    if (!next.gated || (next.frame < static_cast<int>(frame_open_.size()) && frame_open_[next.frame])) beat = &next;
  }
  if (valid_now_ && !beat) violation("source dropped an offered beat");
  valid_now_ = beat != nullptr;
  if (beat && offer_[pos_] < 0) offer_[pos_] = cycle_;
  top_->s_axis_tvalid = valid_now_;
  top_->s_axis_tuser = beat ? beat->user : (rng_() & 1);
  top_->s_axis_tlast = beat ? beat->last : (rng_() & 1);
  set_tdata(beat);

  // sink
  bool ready = true;
  switch (sink_.mode) {
    case SinkPattern::Always: ready = true; break;
    case SinkPattern::Random: ready = std::uniform_real_distribution<double>(0, 1)(rng_) < sink_.prob; break;
    case SinkPattern::LineEnd:
    case SinkPattern::Long: ready = cycle_ >= stall_until_; break;
    case SinkPattern::Periodic: ready = cycle_ % std::max(1, sink_.every) == 0; break;
  }
  ready_now_ = ready;
  top_->m_axis_tready = ready;
}

void Env::sample() {
  // input handshake
  tready_now_ = top_->s_axis_tready != 0;
  fired_in_ = valid_now_ && tready_now_ && rst_n_;
  stalled_now_ = valid_now_ && !tready_now_;
  if (stalled_now_ && rst_n_) ++stall_cycles_;

  // reset values of the handshakes
  if (!rst_n_) {
    if (top_->s_axis_tready) violation("s_axis_tready high during reset");
    if (top_->m_axis_tvalid) violation("m_axis_tvalid high during reset");
    if (top_->pready) violation("pready high during reset");
    if (top_->irq) violation("irq high during reset");
  }

  if (top_->irq && rst_n_ && irq_first_ < 0) irq_first_ = cycle_;
  if ((top_->irq != 0) != irq_level_) {
    irq_level_ = top_->irq != 0;
    irq_edges_.push_back(cycle_);
  }

  // APB
  if (psel_ && penable_ && top_->pready && !apb_done_) {
    apb_done_ = true;
    apb_result_.data = top_->prdata;
    apb_result_.error = top_->pslverr != 0;
    apb_result_.access_cycle = cycle_;
  }

  // output monitor
  const bool valid = top_->m_axis_tvalid != 0;
  OutBeat now;
  now.data = top_->m_axis_tdata;
  now.keep = top_->m_axis_tkeep;
  now.last = top_->m_axis_tlast != 0;
  now.user = top_->m_axis_tuser != 0;
  now.cycle = cycle_;
  // reset clears tvalid, so a beat held by the link ends there
  if (held_ && rst_n_) {
    if (!valid) {
      violation("m_axis_tvalid dropped before the beat was accepted");
    } else if (now.data != held_beat_.data || now.keep != held_beat_.keep || now.last != held_beat_.last ||
               now.user != held_beat_.user) {
      violation("m_axis payload changed while valid and not ready");
    }
  }
  held_ = valid && !ready_now_ && rst_n_;
  held_beat_ = now;
  if (valid && ready_now_ && rst_n_) {
    beats_.push_back(now);
    out_bytes_ += __builtin_popcount(now.keep);
    if (now.keep == 0) violation("output beat with empty tkeep");
    if (now.last) {
      ++out_packets_;
      bool chosen = false;
      if (sink_.mode == SinkPattern::LineEnd) {
        const long line_packet = out_packets_;  // packet count including headers
        chosen = sink_.every > 0 && line_packet % sink_.every == 0;
        for (int p : sink_.packets) chosen = chosen || p == line_packet;
      } else if (sink_.mode == SinkPattern::Long) {
        for (int p : sink_.packets) chosen = chosen || p == out_packets_;
      }
      if (chosen) {
        stall_until_ = cycle_ + 1 + sink_.stall;
        if (stall_start_ < 0 && sink_.stall > 0) stall_start_ = cycle_ + 1;
      }
    }
  }

  // observation points
  for (int c = 0; c < kCores; ++c) {
    if (field(top_->obs_rec_valid, c, 1) && rst_n_) {
      RecGroup g;
      g.cycle = cycle_;
      g.set_id = static_cast<int>(field(top_->obs_rec_set_id, c, 1));
      g.frame_first = field(top_->obs_rec_frame_first, c, 1);
      g.frame_last = field(top_->obs_rec_frame_last, c, 1);
      g.slice_first = field(top_->obs_rec_slice_first, c, 1);
      g.slice_last = field(top_->obs_rec_slice_last, c, 1);
      g.line_first = field(top_->obs_rec_line_first, c, 1);
      g.line_last = field(top_->obs_rec_line_last, c, 1);
      g.first_line = field(top_->obs_rec_first_line, c, 1);
      g.chroma_lines = static_cast<int>(field(top_->obs_rec_chroma_lines, 2 * c, 2));
      g.group = static_cast<int>(field(top_->obs_rec_group, kGroupBits * c, kGroupBits));
      g.line = static_cast<int>(field(top_->obs_rec_line, kLineBits * c, kLineBits));
      g.last_pix = static_cast<int>(field(top_->obs_rec_last_pix, 2 * c, 2));
      g.comp = static_cast<int>(field(top_->obs_rec_comp, udc::kNumComp * c, udc::kNumComp));
      for (int j = 0; j < 3; ++j)
        for (int comp = 0; comp < udc::kNumComp; ++comp)
          g.pix[j][comp] = static_cast<int>(
              field(top_->obs_rec_pix, ((c * 3 + j) * udc::kNumComp + comp) * kSampleBits, kSampleBits));
      rec_[c].push_back(g);
    }
    if (field(top_->obs_coded_valid, c, 1) && rst_n_) {
      CodedRec r;
      r.cycle = cycle_;
      r.frame_first = field(top_->obs_coded_frame_first, c, 1);
      r.slice_first = field(top_->obs_coded_slice_first, c, 1);
      r.group = static_cast<int>(field(top_->obs_coded_group, kGroupBits * c, kGroupBits));
      r.line = static_cast<int>(field(top_->obs_coded_line, kLineBits * c, kLineBits));
      r.mode = static_cast<int>(field(top_->obs_coded_mode, 2 * c, 2));
      r.flat = field(top_->obs_coded_flat, c, 1);
      r.qp = static_cast<int>(field(top_->obs_coded_qp, kQpBits * c, kQpBits));
      r.bp_use = field(top_->obs_coded_bp_use, c, 1);
      r.bp_repeat = field(top_->obs_coded_bp_repeat, c, 1);
      r.bp_code = static_cast<int>(field(top_->obs_coded_bp_vector_code, kBpVectorBits * c, kBpVectorBits));
      for (int j = 0; j < 3; ++j)
        r.ich[j] = static_cast<int>(field(top_->obs_coded_ich_index, (c * 3 + j) * kIchIndexBits, kIchIndexBits));
      r.present = static_cast<int>(field(top_->obs_coded_unit_present, 3 * c, 3));
      for (int comp = 0; comp < 3; ++comp) {
        r.width[comp] = static_cast<int>(field(top_->obs_coded_width, (c * 3 + comp) * kWidthBits, kWidthBits));
        r.prefix[comp] = static_cast<int>(field(top_->obs_coded_prefix, (c * 3 + comp) * kWidthBits, kWidthBits));
        for (int j = 0; j < 3; ++j)
          r.value[comp][j] = static_cast<int>(
              field(top_->obs_coded_value, ((c * 3 + comp) * 3 + j) * kResidualBits, kResidualBits));
      }
      r.size = static_cast<int>(field(top_->obs_coded_size, kSizeBits * c, kSizeBits));
      coded_[c].push_back(r);
    }
  }
}

void Env::after_edge() {
  if (fired_in_) {
    valid_now_ = false;
    accept_[pos_] = cycle_;
    ++pos_;
    eligible_at_ = cycle_ + 1 + (pos_ < queue_.size() ? queue_[pos_].gap_before : 0);
  }
}

// SOURCE
void Env::push(const InBeat& beat) {
  const bool was_idle = pos_ >= queue_.size();
  queue_.push_back(beat);
  accept_.push_back(-1);
  offer_.push_back(-1);
  if (was_idle) eligible_at_ = std::max(eligible_at_, cycle_ + beat.gap_before);
  if (beat.frame >= static_cast<int>(frame_open_.size())) frame_open_.resize(static_cast<size_t>(beat.frame) + 1);
}

void Env::open_frame(int frame) {
  if (frame >= static_cast<int>(frame_open_.size())) frame_open_.resize(static_cast<size_t>(frame) + 1);
  frame_open_[static_cast<size_t>(frame)] = true;
}

void Env::close_frames_from(int frame) {
  for (size_t f = static_cast<size_t>(std::max(frame, 0)); f < frame_open_.size(); ++f) frame_open_[f] = false;
}

void Env::drop_pending() {
  queue_.resize(pos_);
  accept_.resize(pos_);
  offer_.resize(pos_);
  valid_now_ = false;
}

void Env::clear_outputs() {
  beats_.clear();
  held_ = false;
  out_packets_ = 0;
  out_bytes_ = 0;
  stall_until_ = -1;
  stall_start_ = -1;
  for (auto& v : rec_) v.clear();
  for (auto& v : coded_) v.clear();
}

// REGISTER ACCESS
void Env::apb_begin(bool write, uint32_t addr, uint32_t data, uint8_t strb) {
  psel_ = true;
  penable_ = false;
  pwrite_ = write;
  paddr_ = addr;
  pwdata_ = data;
  pstrb_ = strb;
  apb_done_ = false;
}

ApbResult Env::apb_finish(const std::function<void()>& between_phases) {
  tick();  // setup phase
  if (between_phases) between_phases();
  penable_ = true;
  int wait = 0;
  do {
    tick();
    if (++wait > kApbTimeout && !apb_done_) {
      psel_ = penable_ = false;
      throw std::runtime_error("APB access did not complete");
    }
  } while (!apb_done_);
  psel_ = penable_ = false;
  apb_result_.wait = wait;
  return apb_result_;
}

ApbResult Env::apb(bool write, uint32_t addr, uint32_t data, uint8_t strb) {
  apb_begin(write, addr, data, strb);
  return apb_finish();
}

ApbResult Env::apb_write(uint32_t addr, uint32_t data, uint8_t strb) { return apb(true, addr, data, strb); }

ApbResult Env::apb_read(uint32_t addr) { return apb(false, addr, 0, 0); }

}  // namespace udc_tb
