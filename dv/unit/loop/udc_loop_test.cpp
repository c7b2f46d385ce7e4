#include <algorithm>
#include <deque>
#include <map>
#include <memory>

#include "Vudc_loop_tb.h"
#include "udc_model_int.h"
#include "udc_unit.h"

using namespace udc_unit;

namespace {

// SCENARIOS
// QPs come from the model's rate controller fed with the model's sizes, or are drawn.
enum class Qps { Model, Random, Walk };

struct FrameSpec {
  int set;
  udc::Config cfg;
  Qps qps;
  Content content;
};

struct Scenario {
  std::string name;
  std::vector<FrameSpec> frames;
  int gap_percent;    // groups with extra idle cycles before them
  int short_percent;  // line changes at the shortest legal distance
};

udc::Config tuned(udc::Config cfg, int flat_threshold, int flat_qp) {
  cfg.flat_threshold = flat_threshold;
  cfg.flat_qp = flat_qp;
  return cfg;
}

udc::Config with_ich(udc::Config cfg) {
  cfg.ich_en = true;
  return cfg;
}

udc::Config with_bp(udc::Config cfg) {
  cfg.bp_en = true;
  return cfg;
}

std::vector<Scenario> scenarios() {
  std::vector<Scenario> list;
  list.push_back({"loop_rgb8_l16",
                  {{0, make_config(16, 8, 137, false, 8, 8), Qps::Model, Content::Natural},
                   {1, make_config(16, 8, 192, false, 8, 6), Qps::Random, Content::Natural},
                   {0, make_config(16, 8, 128, false, 8, 6), Qps::Walk, Content::Extremes},
                   {1, tuned(make_config(16, 8, 160, false, 8, 2), 8, 0), Qps::Model, Content::Edges}},
                  15,
                  80});
  list.push_back({"loop_ycc8_l20",
                  {{0, make_config(20, 8, 128, true, 8, 8), Qps::Model, Content::Natural},
                   {1, make_config(20, 8, 160, true, 8, 6), Qps::Random, Content::Noise},
                   {0, make_config(20, 8, 192, true, 8, 6), Qps::Walk, Content::Natural}},
                  15,
                  80});
  list.push_back({"loop_rgb10_l20",
                  {{0, make_config(20, 10, 137, false, 8, 8), Qps::Model, Content::Natural},
                   {1, make_config(20, 10, 160, false, 8, 6), Qps::Random, Content::Extremes},
                   {0, tuned(make_config(20, 10, 192, false, 8, 2), 1, 5), Qps::Walk, Content::Natural}},
                  15,
                  80});
  list.push_back({"loop_ycc10_l16",
                  {{0, make_config(16, 10, 160, true, 8, 8), Qps::Model, Content::Natural},
                   {1, make_config(16, 10, 137, true, 8, 6), Qps::Random, Content::Natural},
                   {0, make_config(16, 10, 192, true, 8, 6), Qps::Walk, Content::Edges}},
                  15,
                  80});
  list.push_back({"loop_rgb12_l16",
                  {{0, make_config(16, 12, 192, false, 8, 8), Qps::Model, Content::Natural},
                   {1, make_config(16, 12, 192, false, 8, 6), Qps::Random, Content::Extremes},
                   {0, make_config(16, 12, 192, false, 8, 6), Qps::Walk, Content::Noise}},
                  15,
                  80});
  list.push_back({"loop_ycc12_l20",
                  {{0, make_config(20, 12, 137, true, 8, 8), Qps::Model, Content::Natural},
                   {1, make_config(20, 12, 160, true, 8, 6), Qps::Random, Content::Natural},
                   {0, make_config(20, 12, 192, true, 8, 6), Qps::Walk, Content::Extremes}},
                  15,
                  80});
  list.push_back({"loop_l1024",
                  {{0, make_config(1024, 10, 100, false, 8, 1), Qps::Model, Content::Natural},
                   {1, make_config(1024, 12, 128, true, 8, 1), Qps::Random, Content::Natural},
                   {0, make_config(1024, 8, 96, false, 8, 1), Qps::Walk, Content::Noise}},
                  5,
                  50});
  // Sets of different slice widths and formats alternate in one column.
  list.push_back({"loop_sets",
                  {{0, make_config(16, 8, 137, false, 8, 2), Qps::Model, Content::Natural},
                   {1, make_config(20, 12, 137, true, 8, 2), Qps::Model, Content::Natural},
                   {0, make_config(24, 10, 128, false, 8, 6), Qps::Random, Content::Natural},
                   {1, make_config(20, 12, 137, true, 8, 6), Qps::Walk, Content::Natural},
                   {0, make_config(1024, 8, 128, true, 8, 1), Qps::Model, Content::Edges}},
                  10,
                  100});
  // The history candidate joins the loop at its entry.
  list.push_back({"loop_ich",
                  {{0, with_ich(make_config(16, 8, 137, false, 8, 4)), Qps::Model, Content::Edges},
                   {1, with_ich(make_config(20, 10, 160, true, 8, 4)), Qps::Walk, Content::Extremes},
                   {0, with_ich(make_config(16, 8, 137, false, 8, 4)), Qps::Random, Content::Natural},
                   {1, make_config(20, 10, 160, true, 8, 2), Qps::Model, Content::Edges},
                   {0, with_ich(make_config(24, 12, 192, false, 8, 4)), Qps::Model, Content::Flat}},
                  15,
                  80});
  list.push_back({"loop_ich_l1024",
                  {{0, with_ich(make_config(1024, 10, 128, false, 8, 1)), Qps::Model, Content::Natural},
                   {1, with_ich(make_config(1024, 8, 96, true, 8, 1)), Qps::Walk, Content::Edges}},
                  5,
                  50});
  // BP decided inside the predictor, from group n - 2
  list.push_back({"loop_bp",
                  {{0, with_bp(make_config(64, 10, 128, false, 8, 2)), Qps::Model, Content::Edges},
                   {1, with_bp(with_ich(make_config(100, 8, 160, true, 8, 2))), Qps::Walk, Content::Natural},
                   {0, with_bp(make_config(64, 10, 128, false, 8, 2)), Qps::Random, Content::Natural},
                   {1, with_bp(make_config(1024, 12, 192, false, 8, 1)), Qps::Model, Content::Edges},
                   {0, with_bp(make_config(64, 10, 128, false, 8, 2)), Qps::Model, Content::Periodic},
                   {1, with_bp(with_ich(make_config(100, 8, 160, true, 8, 2))), Qps::Walk, Content::Periodic},
                   {0, with_bp(make_config(64, 10, 128, false, 8, 2)), Qps::Walk, Content::Periodic},
                   {1, with_bp(make_config(64, 12, 160, false, 8, 2)), Qps::Random, Content::Periodic},
                   {0, with_bp(make_config(64, 8, 104, false, 8, 2)), Qps::Model, Content::Periodic}},
                  10,
                  80});
  // Subsampled chroma: one chroma unit in most groups, two in the last group of odd G.
  list.push_back({"loop_ycc422",
                  {{0, with_chroma(make_config(16, 8, 160, true, 8, 4), udc::kChroma422), Qps::Model, Content::Natural},
                   {1, with_chroma(make_config(20, 10, 192, true, 8, 4), udc::kChroma422), Qps::Random,
                    Content::Edges},
                   {0, with_chroma(make_config(28, 12, 192, true, 8, 4), udc::kChroma422), Qps::Walk,
                    Content::Natural}},
                  15,
                  80});
  list.push_back({"loop_ycc420",
                  {{0, with_chroma(make_config(20, 8, 160, true, 8, 4), udc::kChroma420), Qps::Model, Content::Natural},
                   {1, with_chroma(make_config(28, 10, 192, true, 9, 3), udc::kChroma420), Qps::Random,
                    Content::Edges},
                   {0, with_chroma(make_config(24, 10, 192, true, 8, 4), udc::kChroma420), Qps::Walk,
                    Content::Natural}},
                  15,
                  80});
  return list;
}

// EXPECTED GROUPS
struct Expected {
  Tag tag;
  std::array<udc::Pixel, udc::kGroupPix> pix{};  // coded source as sent
  int present = 0;                               // components the group codes
  bool flat = false;
  int qp = 0;
  udc::GroupOut out;
  int frame = 0;
  long index = 0;
};

struct Frame {
  udc::Config cfg;
  udc::Derived drv;
  int set;
};

class LoopTest {
 public:
  LoopTest(const Scenario& sc, const Args& args, Vudc_loop_tb* top, VerilatedContext* ctx)
      : sc_(sc), args_(args), top_(top), clock_(ctx, top), verdict_("loop/" + sc.name), rng_(args.seed) {}

  int run();

 private:
  void build();
  void code_frame(size_t f);
  void drive_idle();
  void check_request(uint64_t cycle);
  void check_exit(uint64_t cycle);

  const Scenario& sc_;
  Args args_;
  Vudc_loop_tb* top_;
  Clock<Vudc_loop_tb> clock_;
  Verdict verdict_;
  std::mt19937_64 rng_;
  std::deque<Frame> frames_;
  std::vector<Expected> groups_;
  Bits cfg_bits_{kCfgSets * cfg_layout().total()};
  std::deque<long> await_request_;
  std::deque<long> await_exit_;
  std::map<uint64_t, long> qp_due_;
  std::array<long, 4> modes_{};
  long bp_below_qp_ = 0;  // BP decisions coded as MAP below the lowest BP QP
};

// BP decision input of group k from the source of group k - 2 and the reconstructed line above
udc::BpIn bp_input(const udc::Format& fmt, const udc::CodedPicture& coded, const udc::SliceContext& ctx, int L, int y,
                   int line, int k) {
  udc::BpIn in;
  in.k = k;
  in.fmt = fmt;
  in.first_line = line == 0;
  in.last_vector = ctx.last_bp();
  const int i2 = udc::kGroupPix * (k - 2);
  for (int idx = 0; idx < udc::kBpMaxVector + udc::kGroupPix; ++idx) {
    const int pos = i2 - udc::kBpMaxVector + idx;
    if (pos < 0) continue;
    for (int c = 0; c < udc::kNumComp; ++c) in.src[idx][c] = coded.at(std::min(pos, L - 1), y, c);
  }
  if (line > 0)
    for (int t = 0; t < udc::kGroupPix + 1; ++t)
      for (int c = 0; c < udc::kNumComp; ++c)
        in.above[t][c] = ctx.rec_line(line - 1, c)[std::clamp(i2 - 1 + t, 0, L - 1)];
  for (int c = 0; c < udc::kNumComp; ++c) in.mid[c] = udc::midpoint(fmt, c);
  return in;
}

void LoopTest::code_frame(size_t f) {
  const FrameSpec& spec = sc_.frames[f];
  const Frame& frame = frames_[f];
  const udc::Config& cfg = frame.cfg;
  const udc::Derived& drv = frame.drv;
  const udc::Format fmt = udc::make_format(cfg);
  const udc::Picture pic = make_picture(cfg, spec.content, rng_);
  const udc::CodedPicture coded = udc::to_coded(cfg, pic);
  const int rows = cfg.pic_height / cfg.slice_height;
  int walk = static_cast<int>(rng_() % (drv.qp_max + 1));

  for (int row = 0; row < rows; ++row) {
    const udc::SlicePlan plan = udc::make_slice_plan(cfg, drv, row);
    const std::vector<Tag> tags = slice_tags(drv, plan, frame.set, row, rows);
    udc::SliceContext ctx(cfg, drv, plan);
    udc::RateController rc(cfg, drv, plan);
    for (int l = 0; l < cfg.slice_height; ++l) {
      ctx.start_line();
      udc::BpState bp_state;
      const int y = row * cfg.slice_height + l;
      for (int k = 0; k < drv.G; ++k) {
        const int n = l * drv.G + k;
        Expected e;
        e.tag = tags[n];
        e.frame = static_cast<int>(f);
        e.index = static_cast<long>(groups_.size());
        udc::GroupIn in = ctx.make_input(n);
        // a chroma unit holds samples 3u to 3u + 2 of its line, padded by the last
        // real one, and a component the group does not code is zero
        for (int c = 0; c < udc::kNumComp; ++c) {
          const udc::UnitPlace& place = plan.layout[n].unit[c];
          if (!place.present) continue;
          e.present |= 1 << c;
          for (int j = 0; j < udc::kGroupPix; ++j) {
            const int x = std::min(place.start + j, place.line_len - 1);
            in.unit[c].src[j] = coded.at(x, y, c);
            e.pix[j][c] = in.unit[c].src[j];
          }
        }
        in.flat = udc::flatness(fmt, cfg.flat_threshold, in);
        switch (spec.qps) {
          case Qps::Model: in.qp = rc.request_qp(n, in.flat); break;
          case Qps::Random: in.qp = static_cast<int>(rng_() % (drv.qp_max + 1)); break;
          case Qps::Walk:
            walk = std::clamp(walk + static_cast<int>(rng_() % 5) - 2, 0, drv.qp_max);
            in.qp = walk;
            break;
        }
        e.flat = in.flat;
        e.qp = in.qp;
        if (drv.bp_on) {
          udc::BpIn bp_in = bp_input(fmt, coded, ctx, cfg.slice_width, y, l, k);
          if (k >= 2) bp_in.qp = groups_[groups_.size() - 2].qp;
          in.bp = udc::bp_decide(bp_in, bp_state);
          if (in.bp.use && in.qp < udc::kBpMinQp) {
            in.bp = udc::BpChoice{};
            ++bp_below_qp_;
          }
        }
        e.out = udc::code_group(fmt, in);
        if (spec.qps == Qps::Model) rc.report_size(n, e.out.size);
        ctx.finish_group(n, e.out);
        ++modes_[static_cast<size_t>(e.out.mode)];
        groups_.push_back(e);
      }
    }
  }
}

void LoopTest::build() {
  for (size_t f = 0; f < sc_.frames.size(); ++f) {
    const FrameSpec& spec = sc_.frames[f];
    frames_.push_back({spec.cfg, derive_or_die(spec.cfg, sc_.name.c_str()), spec.set});
    code_frame(f);
  }
}

void LoopTest::drive_idle() {
  top_->ife_core_group_valid = 0;
  top_->rc_pred_qp_valid = 0;
  top_->rc_pred_qp = 0;
}

// QP REQUESTS
void LoopTest::check_request(uint64_t cycle) {
  if (!top_->pred_rc_qp_req_valid) return;
  if (await_request_.empty()) {
    verdict_.error(cycle, "QP request without a group");
    return;
  }
  const Expected& e = groups_[await_request_.front()];
  await_request_.pop_front();
  verdict_.count_check();
  const uint32_t tag = pack_tag(e.tag);
  if (top_->pred_rc_qp_req_tag != tag)
    verdict_.mismatch(cycle, e.index, "qp request tag (" + tag_text(e.tag) + ")", top_->pred_rc_qp_req_tag, tag);
  if (top_->pred_rc_qp_req_flat != e.flat)
    verdict_.mismatch(cycle, e.index, "flat (" + tag_text(e.tag) + ")", top_->pred_rc_qp_req_flat, e.flat);
  qp_due_[cycle + 2] = e.index;
}

// LOOP EXIT
void LoopTest::check_exit(uint64_t cycle) {
  if (!top_->pred_ec_group_valid) return;
  if (await_exit_.empty()) {
    verdict_.error(cycle, "coded group without a group");
    return;
  }
  const Expected& e = groups_[await_exit_.front()];
  await_exit_.pop_front();
  const Layout& l = cgroup_layout();
  const Bits got = from_port(top_->pred_ec_group);
  const std::string where = " (" + tag_text(e.tag) + ")";
  auto expect = [&](const std::string& field, long long value, long long wanted) {
    verdict_.count_check();
    if (value != wanted) verdict_.mismatch(cycle, e.index, field + where, value, wanted);
  };
  expect("tag", static_cast<long long>(got.get(l, "tag")), pack_tag(e.tag));
  expect("mode", static_cast<long long>(got.get(l, "mode")), static_cast<int>(e.out.mode));
  expect("flat", static_cast<long long>(got.get(l, "flat")), e.flat);
  expect("qp", static_cast<long long>(got.get(l, "qp")), e.qp);
  // use_bp, repeat_vector and vector_code are checked in BP groups only
  if (e.out.mode == udc::Mode::Bp) {
    const int bp = static_cast<int>(got.get(l, "bp"));
    expect("use_bp", (bp >> (udc::kBpVectorBits + 1)) & 1, 1);
    expect("repeat_vector", (bp >> udc::kBpVectorBits) & 1, e.out.bp.repeat);
    if (!e.out.bp.repeat)
      expect("vector_code", bp & ((1 << udc::kBpVectorBits) - 1), e.out.bp.vector - udc::kBpMinVector);
  }
  expect("size", static_cast<long long>(got.get(l, "size")), e.out.size);
  const bool ich = e.out.mode == udc::Mode::Ich;
  for (int c = 0; c < udc::kNumComp; ++c) {
    const std::string comp = "[" + std::to_string(c) + "]";
    const bool present = (e.present >> c) & 1;
    expect("unit_present" + comp, static_cast<long long>(got.get(l, "unit_present", c)), present);
    if (!present || ich) continue;
    expect("width" + comp, static_cast<long long>(got.get(l, "width", c)), e.out.width[c]);
    expect("prefix" + comp, static_cast<long long>(got.get(l, "prefix", c)), e.out.prefix[c]);
    for (int j = 0; j < udc::kGroupPix; ++j) {
      const long long mask = (1 << kResidualBits) - 1;
      expect("value" + comp + "[" + std::to_string(j) + "]",
             static_cast<long long>(got.get(l, "value", 3 * c + j)), e.out.q[c][j] & mask);
    }
  }
  if (ich)
    for (int j = 0; j < udc::kGroupPix; ++j)
      expect("ich_index[" + std::to_string(j) + "]", static_cast<long long>(got.get(l, "ich_index", j)),
             e.out.ich_index[j]);

  // size, line-store write and their tags
  const uint32_t tag = pack_tag(e.tag);
  expect("pred_rc_size_valid", top_->pred_rc_size_valid, 1);
  expect("pred_rc_size", top_->pred_rc_size, e.out.size);
  expect("pred_rc_size_tag", top_->pred_rc_size_tag, tag);
  expect("pred_lbuf_wr_valid", top_->pred_lbuf_wr_valid, 1);
  expect("pred_lbuf_wr_tag", top_->pred_lbuf_wr_tag, tag);
  expect("pred_lbuf_wr_comp", top_->pred_lbuf_wr_comp, e.present);
  const Bits rec = from_port(top_->pred_lbuf_wr_pix);
  for (int j = 0; j < udc::kGroupPix; ++j)
    for (int c = 0; c < udc::kNumComp; ++c)
      if ((e.present >> c) & 1)
          expect("rec[" + std::to_string(j) + "][" + std::to_string(c) + "]",
               static_cast<long long>(rec.get(j * kPixelBits + c * kSampleBits, kSampleBits)), e.out.rec[c][j]);
}

// RUN
int LoopTest::run() {
  top_->eval();
  check_width("udc_cfg_t", cfg_layout().total(), top_->tb_cfg_bits);
  check_width("udc_gtag_t", tag_layout().total(), top_->tb_tag_bits);
  check_width("udc_sgroup_t", kTagBits + udc::kGroupPix * kPixelBits, top_->tb_sgroup_bits);
  check_width("udc_cgroup_t", cgroup_layout().total(), top_->tb_cgroup_bits);
  build();

  std::vector<int> set_frame(kCfgSets, -1);
  for (size_t f = 0; f < frames_.size(); ++f) {
    const int set = frames_[f].set;
    if (set_frame[set] >= 0) continue;
    set_frame[set] = static_cast<int>(f);
    pack_cfg(cfg_bits_, set, frames_[f].cfg, frames_[f].drv);
  }
  to_port(top_->cfg_sets, cfg_bits_);

  drive_idle();
  top_->ife_core_group = {};
  top_->rst_n = 0;
  for (int i = 0; i < 16; ++i) {
    clock_.settle();
    clock_.edge();
  }
  top_->rst_n = 1;
  for (int i = 0; i < 10; ++i) {
    clock_.settle();
    clock_.edge();
  }

  const long total = static_cast<long>(groups_.size());
  long next = 0;
  long earliest = static_cast<long>(clock_.cycle());
  long blocked_until = 0;
  std::vector<long> exit_cycle(total, -1);
  long exits = 0;
  const uint64_t limit = args_.max_cycles ? args_.max_cycles : static_cast<uint64_t>(total) * 40 + 5000;
  Bits group_bits(kTagBits + udc::kGroupPix * kPixelBits);

  while (exits < total || !qp_due_.empty()) {
    const uint64_t cycle = clock_.cycle();
    if (cycle > limit) {
      verdict_.error(cycle, "watchdog: " + std::to_string(total - exits) + " groups did not leave the loop");
      break;
    }
    drive_idle();

    // GROUP ISSUE
    bool issue = next < total && static_cast<long>(cycle) >= earliest && static_cast<long>(cycle) >= blocked_until;
    if (issue && groups_[next].tag.frame_first && set_frame[groups_[next].tag.set_id] != groups_[next].frame) {
      // rewrite a set only when every group of its previous frame has left the loop
      issue = false;
      const Expected& e = groups_[next];
      bool idle = true;
      for (long i = 0; i < next; ++i) {
        const bool busy = exit_cycle[i] < 0 || exit_cycle[i] + 4 > static_cast<long>(cycle);
        if (groups_[i].tag.set_id == e.tag.set_id && busy) idle = false;
      }
      if (idle) {
        pack_cfg(cfg_bits_, e.tag.set_id, frames_[e.frame].cfg, frames_[e.frame].drv);
        to_port(top_->cfg_sets, cfg_bits_);
        set_frame[e.tag.set_id] = e.frame;
        blocked_until = static_cast<long>(cycle) + kCfgSettleCycles;
      }
    }
    if (issue) {
      const Expected& e = groups_[next];
      pack_group(group_bits, e.tag, e.pix);
      top_->ife_core_group_valid = 1;
      to_port(top_->ife_core_group, group_bits);
      await_request_.push_back(next);
      await_exit_.push_back(next);

      // front-end cadence, with the shortest line change most of the time
      earliest = static_cast<long>(cycle) + group_spacing(e.tag.group, sc_.short_percent, sc_.gap_percent, rng_);
      ++next;
    }

    // QP ANSWERS
    auto due = qp_due_.find(cycle);
    if (due != qp_due_.end()) {
      top_->rc_pred_qp_valid = 1;
      top_->rc_pred_qp = static_cast<uint8_t>(groups_[due->second].qp);
      qp_due_.erase(due);
    }

    clock_.settle();
    check_request(cycle);
    if (top_->pred_ec_group_valid) {
      if (!await_exit_.empty()) exit_cycle[await_exit_.front()] = static_cast<long>(cycle);
      check_exit(cycle);
      ++exits;
    }
    clock_.edge();
    if (clock_.assertion_failed()) {
      verdict_.error(cycle, "assertion failed in a bound checker");
      break;
    }
    if (verdict_.failed() && !args_.verbose) break;
  }
  bool ich_frames = false;
  for (const Frame& frame : frames_) ich_frames = ich_frames || frame.drv.ich_on;
  bool bp_frames = false;
  for (const Frame& frame : frames_) bp_frames = bp_frames || frame.drv.bp_on;
  if (ich_frames && modes_[static_cast<size_t>(udc::Mode::Ich)] == 0 && !verdict_.failed())
    verdict_.error(clock_.cycle(), "coverage: ICH is enabled but no group is coded in ICH mode");
  if (bp_frames && modes_[static_cast<size_t>(udc::Mode::Bp)] == 0 && !verdict_.failed())
    verdict_.error(clock_.cycle(), "coverage: BP is enabled but no group is coded in BP mode");
  if (bp_frames && bp_below_qp_ == 0 && !verdict_.failed())
    verdict_.error(clock_.cycle(), "coverage: no BP decision falls below the lowest BP QP");
  verdict_.note(std::to_string(total) + " groups, " + std::to_string(modes_[0]) + " MAP, " +
                std::to_string(modes_[2]) + " midpoint, " + std::to_string(modes_[3]) + " ICH, " +
                std::to_string(modes_[1]) + " BP, " + std::to_string(bp_below_qp_) + " BP decisions below QP " +
                std::to_string(udc::kBpMinQp));
  return verdict_.finish();
}

}  // namespace

int main(int argc, char** argv) {
  return run_scenario_main<Vudc_loop_tb, LoopTest>(argc, argv, "loop", scenarios());
}
