#include <algorithm>
#include <deque>
#include <map>
#include <memory>

#include "Vudc_rc_tb.h"
#include "udc_unit.h"

using namespace udc_unit;

namespace {

// The rate controller implements 4:2:2 and 4:2:0, which the chip's validation still rejects.
const udc::ImplSupports kRcSupports{true, true, true, false, false};

// SCENARIOS
enum class Sizes { Model, Random, Max, Min };

struct FrameSpec {
  int set;
  udc::Config cfg;
  Sizes sizes;
  Content content;
};

struct Scenario {
  std::string name;
  std::vector<FrameSpec> frames;
  int late_percent;  // sizes held back to the last legal cycle
  int gap_percent;   // groups with extra idle cycles before them
};

udc::Config with_rc(udc::Config cfg, int first_line_offset, int flat_qp, int flat_threshold) {
  cfg.first_line_offset = first_line_offset;
  cfg.flat_qp = flat_qp;
  cfg.flat_threshold = flat_threshold;
  return cfg;
}

// Uneven thresholds and a table that is not monotonic
udc::Config custom_table(udc::Config cfg) {
  cfg.qp_table = {3, 0, 5, 2, 7, 7, 9, 4, 12, 11, 15, 13, 18, 20, 22, 22};
  cfg.thresh_frac = {2, 9, 30, 31, 60, 90, 100, 101, 150, 170, 200, 201, 230, 250, 255};
  cfg.first_line_offset = -8;
  cfg.flat_qp = 9;
  return cfg;
}

udc::Config permissive(udc::Config cfg) {
  cfg.qp_table.fill(0);
  cfg.flat_qp = 0;
  return cfg;
}

udc::Config at_qp_max(udc::Config cfg) {
  cfg.qp_table.fill(2 * (cfg.bpc - 1));
  cfg.flat_qp = 2 * (cfg.bpc - 1);
  return cfg;
}

std::vector<Scenario> scenarios() {
  std::vector<Scenario> list;
  list.push_back({"rc_l16",
                  {{0, make_config(16, 8, 137, false), Sizes::Model, Content::Natural},
                   {1, with_rc(make_config(16, 10, 160, true), 2, 4, 6), Sizes::Model, Content::Natural},
                   {0, make_config(16, 12, 192, false, 16, 2), Sizes::Model, Content::Noise},
                   {1, with_rc(make_config(16, 10, 160, true), 2, 4, 6), Sizes::Random, Content::Edges},
                   {0, make_config(16, 8, 128, true, 8, 4), Sizes::Max, Content::Natural},
                   {1, make_config(16, 10, 192, false, 8, 4), Sizes::Model, Content::Flat}},
                  25,
                  20});
  list.push_back({"rc_l20",
                  {{0, make_config(20, 12, 137, false), Sizes::Random, Content::Natural},
                   {1, with_rc(make_config(20, 8, 128, false), -3, 0, 0), Sizes::Model, Content::Natural},
                   {0, make_config(20, 10, 128, true, 16, 1), Sizes::Model, Content::Noise},
                   {1, with_rc(make_config(20, 8, 128, false, 8, 4), -3, 0, 0), Sizes::Min, Content::Natural},
                   {0, make_config(20, 10, 128, true, 16, 1), Sizes::Max, Content::Natural},
                   {1, custom_table(make_config(20, 12, 160, false, 8, 4)), Sizes::Model, Content::Natural},
                   {0, custom_table(make_config(20, 8, 192, true, 8, 4)), Sizes::Random, Content::Natural}},
                  40,
                  10});
  list.push_back({"rc_l1024",
                  {{0, make_config(1024, 10, 100, false), Sizes::Model, Content::Natural},
                   {1, with_rc(make_config(1024, 12, 137, true, 8, 1), 1, 6, 4), Sizes::Model, Content::Edges},
                   {0, make_config(1024, 10, 100, false), Sizes::Random, Content::Natural},
                   {1, make_config(1024, 8, 160, false, 8, 1), Sizes::Model, Content::Flat},
                   {0, make_config(1024, 10, 100, false), Sizes::Min, Content::Natural}},
                  20,
                  5});
  list.push_back({"rc_noise_6bpp",
                  {{0, permissive(make_config(1024, 8, 96, false)), Sizes::Model, Content::Noise},
                   {1, permissive(make_config(100, 12, 96, true, 16, 2)), Sizes::Model, Content::Noise},
                   {0, permissive(make_config(1024, 8, 96, false)), Sizes::Max, Content::Noise},
                   {1, permissive(make_config(100, 12, 96, true, 16, 2)), Sizes::Random, Content::Noise},
                   {0, permissive(with_columns(make_config(1024, 8, 96, false, 8, 1), 2)), Sizes::Model, Content::Noise},
                   {1, permissive(with_columns(make_config(1024, 10, 96, true, 8, 1), 4)), Sizes::Max, Content::Noise}},
                  30,
                  5});
  // Two or more columns bound every line to its own chunk.
  list.push_back({"rc_columns",
                  {{0, with_columns(make_config(100, 8, 128, false, 8, 2), 2), Sizes::Model, Content::Natural},
                   {1, with_columns(make_config(256, 10, 137, true, 8, 1), 4), Sizes::Model, Content::Noise},
                   {0, with_columns(make_config(100, 8, 128, false, 8, 2), 2), Sizes::Max, Content::Natural},
                   {1, with_columns(make_config(1024, 12, 96, false, 8, 1), 3), Sizes::Model, Content::Natural},
                   {0, with_columns(make_config(64, 10, 160, true, 8, 2), 2), Sizes::Random, Content::Natural},
                   {1, with_columns(make_config(256, 8, 192, false, 8, 1), 2), Sizes::Min, Content::Natural}},
                  30,
                  10});
  list.push_back({"rc_tight",
                  {{0, make_config(16, 8, 192, false), Sizes::Max, Content::Natural},
                   {1, make_config(20, 12, 192, true), Sizes::Max, Content::Natural},
                   {0, permissive(make_config(16, 10, 137, false)), Sizes::Max, Content::Natural},
                   {1, make_config(20, 12, 192, true), Sizes::Min, Content::Natural},
                   {0, permissive(make_config(24, 8, 100, false, 16, 2)), Sizes::Random, Content::Natural}},
                  100,
                  0});
  // Subsampled chroma, one column: Smax of the one- and two-unit groups, and
  // largest sizes at the lowest rate so that the slice end term binds.
  list.push_back({"rc_chroma_sub",
                  {{0, permissive(with_chroma(make_config(20, 8, 161, true), udc::kChroma422)), Sizes::Max,
                    Content::Natural},
                   {1, permissive(with_chroma(make_config(32, 12, 161, true, 9, 1), udc::kChroma422)), Sizes::Max,
                    Content::Natural},
                   {0, with_chroma(make_config(24, 10, 128, true), udc::kChroma422), Sizes::Model, Content::Natural},
                   {1, permissive(with_chroma(make_config(28, 10, 101, true, 16, 1), udc::kChroma422)), Sizes::Max,
                    Content::Natural},
                   {0, permissive(with_chroma(make_config(40, 8, 100, true, 9, 1), udc::kChroma420)), Sizes::Max,
                    Content::Natural},
                   {1, permissive(with_chroma(make_config(32, 10, 157, true, 9, 1), udc::kChroma420)), Sizes::Max,
                    Content::Natural},
                   {0, with_chroma(make_config(64, 12, 137, true, 9, 1), udc::kChroma420), Sizes::Model, Content::Natural},
                   {1, permissive(with_chroma(make_config(64, 12, 97, true, 16, 1), udc::kChroma420)), Sizes::Model,
                    Content::Noise},
                   {0, with_chroma(make_config(28, 8, 160, true), udc::kChroma422), Sizes::Random, Content::Natural},
                   {1, with_chroma(make_config(40, 10, 128, true, 9, 1), udc::kChroma420), Sizes::Random,
                    Content::Natural}},
                  30,
                  10});
  // Every group at QPmax codes below the rate, so the fill sits at R(n - K) and the pair's
  // removal bound is the tightest head of the guard.
  list.push_back({"rc_stuffed",
                  {{0, at_qp_max(make_config(16, 8, 137, false)), Sizes::Model, Content::Natural},
                   {1, at_qp_max(make_config(100, 10, 192, true, 8, 2)), Sizes::Random, Content::Natural},
                   {0, at_qp_max(make_config(1024, 12, 160, false, 8, 1)), Sizes::Max, Content::Noise},
                   {1, at_qp_max(make_config(20, 8, 128, false)), Sizes::Min, Content::Natural}},
                  30,
                  10});
  return list;
}

// GROUP STREAM
struct Slice {
  int frame;
  int set;
  const udc::Derived* drv;
  std::unique_ptr<udc::SlicePlan> plan;
  std::unique_ptr<udc::RateController> rc;
  std::vector<Tag> tags;
  std::vector<int> flat;
  std::vector<int> size;  // model sizes, or -1 when drawn at the size cycle
  std::vector<int> model_qp;
  std::vector<int> model_stuff;
  Sizes sizes;
};

struct Group {
  int slice;
  int n;
  long req_cycle = -1;
  long size_cycle = -1;
  int target_delay = 6;
  int qp = -1;
  int size = -1;
};

struct Frame {
  udc::Config cfg;
  udc::Derived drv;
  int set;
};

class RcTest {
 public:
  RcTest(const Scenario& sc, const Args& args, Vudc_rc_tb* top, VerilatedContext* ctx)
      : sc_(sc), args_(args), top_(top), clock_(ctx, top), verdict_("rc/" + sc.name), rng_(args.seed) {}

  int run();

 private:
  void build();
  void drive_idle();
  int draw_size(const Slice& s, int n, int qp);

  const Scenario& sc_;
  Args args_;
  Vudc_rc_tb* top_;
  Clock<Vudc_rc_tb> clock_;
  Verdict verdict_;
  std::mt19937_64 rng_;
  std::deque<Frame> frames_;
  std::vector<Slice> slices_;
  std::vector<Group> groups_;
  Bits cfg_bits_{kCfgSets * cfg_layout().total()};
  long guarded_ = 0;
  long set_writes_ = 0;
  long settle_edge_ = 0;
  long at_max_ = 0;
  long flat_lowered_ = 0;
  long stuffed_ = 0;
  uint32_t qp_seen_ = 0;
};

// STIMULUS PLAN
void RcTest::build() {
  for (size_t f = 0; f < sc_.frames.size(); ++f) {
    const FrameSpec& spec = sc_.frames[f];
    frames_.push_back({spec.cfg, derive_or_die(spec.cfg, sc_.name.c_str(), kRcSupports), spec.set});
    Frame& frame = frames_.back();
    const udc::Config& cfg = frame.cfg;
    const udc::Derived& drv = frame.drv;
    const int rows = cfg.pic_height / cfg.slice_height;
    udc::EncodeResult enc;
    if (spec.sizes == Sizes::Model) {
      const udc::Picture pic = make_picture(cfg, spec.content, rng_);
      enc = udc::encode(cfg, pic, kRcSupports);
      if (enc.status != udc::Status::Ok) throw std::runtime_error("model does not encode the frame");
    }
    for (int row = 0; row < rows; ++row) {
      Slice s;
      s.frame = static_cast<int>(f);
      s.set = spec.set;
      s.drv = &frame.drv;
      s.plan = std::make_unique<udc::SlicePlan>(udc::make_slice_plan(cfg, drv, row));
      s.rc = std::make_unique<udc::RateController>(frame.cfg, frame.drv, *s.plan);
      s.tags = slice_tags(drv, *s.plan, spec.set, row, rows);
      s.sizes = spec.sizes;
      s.flat.assign(drv.Ns, 0);
      s.size.assign(drv.Ns, -1);
      if (spec.sizes == Sizes::Model) {
        const udc::SliceResult& res = enc.slices[static_cast<size_t>(row) * drv.m];
        for (int n = 0; n < drv.Ns; ++n) {
          s.flat[n] = res.groups[n].flat;
          s.size[n] = res.groups[n].size;
          s.model_qp.push_back(res.groups[n].qp);
          s.model_stuff.push_back(res.groups[n].stuff);
        }
      } else {
        for (int n = 0; n < drv.Ns; ++n) s.flat[n] = (rng_() % 100) < 30;
      }
      const int index = static_cast<int>(slices_.size());
      slices_.push_back(std::move(s));
      for (int n = 0; n < drv.Ns; ++n) {
        Group g;
        g.slice = index;
        g.n = n;
        const int pick = static_cast<int>(rng_() % 100);
        if (pick < sc_.late_percent)
          g.target_delay = 1000;
        else if (pick < sc_.late_percent + (100 - sc_.late_percent) / 3)
          g.target_delay = 2;
        else if (pick < sc_.late_percent + 2 * (100 - sc_.late_percent) / 3)
          g.target_delay = 6;
        else
          g.target_delay = 2 + static_cast<int>(rng_() % 9);
        groups_.push_back(g);
      }
    }
  }
}

// Sizes drawn at the size cycle lie between the padded minimum of the group's
// units and Smax at the group's QP.
int RcTest::draw_size(const Slice& s, int n, int qp) {
  int smallest = 0;
  for (const udc::UnitPlace& unit : s.plan->layout[n].unit)
    if (unit.present) smallest += unit.len_min;
  const int largest = s.rc->smax_of(n, qp);
  switch (s.sizes) {
    case Sizes::Max:
      return (rng_() % 100) < 90 ? largest : std::max(smallest, largest - static_cast<int>(rng_() % 4));
    case Sizes::Min:
      return (rng_() % 100) < 90 ? smallest : std::min(largest, smallest + static_cast<int>(rng_() % 4));
    default: break;
  }
  const int pick = static_cast<int>(rng_() % 100);
  if (pick < 20) return largest;
  if (pick < 35) return smallest;
  if (pick < 60) return std::clamp(s.drv->rq + static_cast<int>(rng_() % 7) - 3, smallest, largest);
  return smallest + static_cast<int>(rng_() % (largest - smallest + 1));
}

void RcTest::drive_idle() {
  top_->pred_rc_qp_req_valid = 0;
  top_->pred_rc_size_valid = 0;
  top_->pred_rc_qp_req_tag = 0;
  top_->pred_rc_size_tag = 0;
  top_->pred_rc_qp_req_flat = 0;
  top_->pred_rc_size = 0;
}

// RUN
int RcTest::run() {
  top_->eval();
  check_width("udc_cfg_t", cfg_layout().total(), top_->tb_cfg_bits);
  check_width("udc_gtag_t", tag_layout().total(), top_->tb_tag_bits);
  build();

  // both sets hold their first frames' configurations from reset
  std::vector<int> set_frame(kCfgSets, -1);
  for (size_t f = 0; f < frames_.size() && (set_frame[0] < 0 || set_frame[1] < 0); ++f) {
    const int set = frames_[f].set;
    if (set_frame[set] >= 0) continue;
    set_frame[set] = static_cast<int>(f);
    pack_cfg(cfg_bits_, set, frames_[f].cfg, frames_[f].drv);
  }
  to_port(top_->cfg_sets, cfg_bits_);

  drive_idle();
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
  long next_req = 0;
  long next_size = 0;
  long earliest_req = clock_.cycle();
  long blocked_until = 0;
  std::map<uint64_t, long> qp_due;     // cycle -> group
  std::map<uint64_t, long> stuff_due;  // cycle -> group
  std::vector<int> expected_stuff(total, -1);
  const uint64_t limit = args_.max_cycles ? args_.max_cycles : static_cast<uint64_t>(total) * 40 + 5000;

  while (next_size < total || !qp_due.empty() || !stuff_due.empty()) {
    const uint64_t cycle = clock_.cycle();
    if (cycle > limit) {
      verdict_.error(cycle, "watchdog: " + std::to_string(total - next_size) + " groups not finished");
      break;
    }
    drive_idle();

    // configuration writes ahead of a frame whose set holds another frame
    bool request_ok = next_req < total && static_cast<long>(cycle) >= earliest_req &&
                      static_cast<long>(cycle) >= blocked_until;
    bool waiting_write = false;
    if (request_ok) {
      const Group& g = groups_[next_req];
      const Slice& s = slices_[g.slice];
      if (g.n == 0 && slices_[g.slice].tags[0].frame_first && set_frame[s.set] != s.frame) {
        request_ok = false;
        waiting_write = true;
        bool idle = true;
        for (long i = 0; i < next_req; ++i)
          if (slices_[groups_[i].slice].set == s.set && (groups_[i].size_cycle < 0 ||
                                                         groups_[i].size_cycle + 2 > static_cast<long>(cycle)))
            idle = false;
        if (idle) {
          pack_cfg(cfg_bits_, s.set, frames_[s.frame].cfg, frames_[s.frame].drv);
          to_port(top_->cfg_sets, cfg_bits_);
          set_frame[s.set] = s.frame;
          blocked_until = static_cast<long>(cycle) + kCfgSettleCycles;
          ++set_writes_;
        }
      }
    }

    // size of group n - 3 must be in before the request of group n
    bool forced = false;
    if (request_ok && next_req >= 3 && next_size <= next_req - 3) {
      if (next_size < next_req - 3 || groups_[next_size].req_cycle + 2 > static_cast<long>(cycle))
        throw std::logic_error("stimulus: size window closed");
      forced = true;
      request_ok = false;
    }

    // SIZE
    if (next_size < next_req) {
      Group& g = groups_[next_size];
      const bool ready = g.req_cycle + 2 <= static_cast<long>(cycle);
      const bool due =
          g.req_cycle + g.target_delay <= static_cast<long>(cycle) || next_req == total || waiting_write;
      if (ready && (forced || due)) {
        Slice& s = slices_[g.slice];
        g.size = s.size[g.n] >= 0 ? s.size[g.n] : draw_size(s, g.n, g.qp);
        g.size_cycle = static_cast<long>(cycle);
        expected_stuff[next_size] = s.rc->report_size(g.n, g.size);
        if (expected_stuff[next_size] > 0) ++stuffed_;
        if (!s.model_stuff.empty() && expected_stuff[next_size] != s.model_stuff[g.n])
          throw std::logic_error("stimulus: model stuffing differs from the frame trace");
        top_->pred_rc_size_valid = 1;
        top_->pred_rc_size = static_cast<uint8_t>(g.size);
        top_->pred_rc_size_tag = pack_tag(s.tags[g.n]);
        stuff_due[cycle + 1] = next_size;
        ++next_size;
      }
    }

    // REQUEST
    if (request_ok) {
      Group& g = groups_[next_req];
      Slice& s = slices_[g.slice];
      const Tag& tag = s.tags[g.n];
      g.req_cycle = static_cast<long>(cycle);
      if (set_writes_ > 0 && static_cast<long>(cycle) == blocked_until) ++settle_edge_;
      udc::RcDetail detail;
      g.qp = s.rc->request_qp(g.n, s.flat[g.n] != 0, &detail);
      if (g.qp > detail.q3) ++guarded_;
      if (g.qp == s.drv->qp_max) ++at_max_;
      if (s.flat[g.n] && detail.q3 < detail.q2) ++flat_lowered_;
      qp_seen_ |= 1u << g.qp;
      if (!s.model_qp.empty() && g.qp != s.model_qp[g.n])
        throw std::logic_error("stimulus: model QP differs from the frame trace");
      top_->pred_rc_qp_req_valid = 1;
      top_->pred_rc_qp_req_tag = pack_tag(tag);
      top_->pred_rc_qp_req_flat = static_cast<uint8_t>(s.flat[g.n]);
      qp_due[cycle + 2] = next_req;

      // front-end cadence: three cycles inside a line, real pixels at a line end
      int spacing = tag.group.line_last ? tag.group.last_pix + 1 : udc::kGroupPix;
      if (static_cast<int>(rng_() % 100) < sc_.gap_percent)
        spacing += (rng_() % 8 == 0) ? 20 + static_cast<int>(rng_() % 40) : 1 + static_cast<int>(rng_() % 4);
      earliest_req = static_cast<long>(cycle) + spacing;
      ++next_req;
    }

    // OUTPUTS OF THIS CYCLE
    clock_.settle();
    auto qp_it = qp_due.find(cycle);
    if (qp_it != qp_due.end()) {
      const Group& g = groups_[qp_it->second];
      verdict_.count_check();
      if (!top_->rc_pred_qp_valid)
        verdict_.mismatch(cycle, g.n, "rc_pred_qp_valid (" + tag_text(slices_[g.slice].tags[g.n]) + ")", 0, 1);
      else if (top_->rc_pred_qp != g.qp)
        verdict_.mismatch(cycle, g.n, "qp (" + tag_text(slices_[g.slice].tags[g.n]) + ")", top_->rc_pred_qp, g.qp);
      qp_due.erase(qp_it);
    } else if (top_->rc_pred_qp_valid) {
      verdict_.error(cycle, "rc_pred_qp_valid without a request two cycles earlier");
    }
    auto st_it = stuff_due.find(cycle);
    if (st_it != stuff_due.end()) {
      const Group& g = groups_[st_it->second];
      verdict_.count_check();
      if (!top_->rc_ec_stuff_valid)
        verdict_.mismatch(cycle, g.n, "rc_ec_stuff_valid (" + tag_text(slices_[g.slice].tags[g.n]) + ")", 0, 1);
      else if (top_->rc_ec_stuff != expected_stuff[st_it->second])
        verdict_.mismatch(cycle, g.n, "stuff (" + tag_text(slices_[g.slice].tags[g.n]) + ")", top_->rc_ec_stuff,
                          expected_stuff[st_it->second]);
      stuff_due.erase(st_it);
    } else if (top_->rc_ec_stuff_valid) {
      verdict_.error(cycle, "rc_ec_stuff_valid without a size one cycle earlier");
    }
    if (top_->rc_stat_overflow) verdict_.error(cycle, "rc_stat_overflow asserted");
    clock_.edge();
    if (clock_.assertion_failed()) {
      verdict_.error(cycle, "assertion failed in the bound checker");
      break;
    }
    if (verdict_.failed() && !args_.verbose) break;
  }
  verdict_.note(std::to_string(__builtin_popcount(qp_seen_)) + " QP values, " + std::to_string(guarded_) +
                " raised by the guard, " + std::to_string(at_max_) + " at QPmax, " + std::to_string(flat_lowered_) +
                " lowered by flatness, " + std::to_string(stuffed_) + " stuffed, " + std::to_string(settle_edge_) +
                " first requests at the settle limit");
  if (set_writes_ > 0 && settle_edge_ == 0 && !verdict_.failed())
    verdict_.error(clock_.cycle(), "coverage: no first request of a rewritten set at the settle limit");
  return verdict_.finish();
}

}  // namespace

int main(int argc, char** argv) {
  return run_scenario_main<Vudc_rc_tb, RcTest>(argc, argv, "rc", scenarios());
}
