#include <algorithm>
#include <array>
#include <map>
#include <memory>

#include "Vudc_ich_tb.h"
#include "udc_unit.h"

using namespace udc_unit;

namespace {

// SCENARIOS
enum class Qps { Random, Walk, Zero };

// Ranges of the selected index, counted over pixels of groups with a hit
enum Range { kIndexZero, kIndexNear, kIndexFar, kIndexDeep, kIndexWindow, kNumRanges };
const char* const kRangeNames[kNumRanges] = {"index 0", "indices 1-7", "indices 8-24", "indices 25-31 on a first line",
                                             "window indices 25-31"};

struct Scenario {
  std::string name;
  std::array<udc::Config, kCfgSets> sets;
  std::array<bool, kCfgSets> force_ich;  // ICH_EN set in a subsampled set, which must still never hit
  std::vector<int> frames;               // set of each frame
  Qps qps;
  int palette;                           // colours that the reconstruction is drawn from
  int gap_percent;                       // groups with extra idle cycles before them
  int short_percent;                     // line changes at the shortest legal distance
  unsigned ranges;                       // index ranges the run must hit
};

udc::Config ich_config(int slice_width, int bpc, bool ycbcr, int slice_height, int rows, bool ich_en = true) {
  udc::Config cfg = make_config(slice_width, bpc, bpc == 12 ? 192 : 160, ycbcr, slice_height, rows);
  cfg.ich_en = ich_en;
  return cfg;
}

constexpr unsigned kAllRanges = (1u << kNumRanges) - 1;
constexpr unsigned kShortRanges = kAllRanges & ~(1u << kIndexDeep);

std::vector<Scenario> scenarios() {
  std::vector<Scenario> list;
  list.push_back({"ich_rgb8_l16",
                  {ich_config(16, 8, false, 8, 3), ich_config(20, 8, false, 8, 2)},
                  {false, false},
                  {0, 1, 0, 1, 1, 0},
                  Qps::Random,
                  6,
                  15,
                  80,
                  kShortRanges});
  list.push_back({"ich_ycc10_l20",
                  {ich_config(20, 10, true, 8, 2), ich_config(24, 10, true, 8, 3)},
                  {false, false},
                  {0, 1, 1, 0, 0, 1},
                  Qps::Random,
                  8,
                  15,
                  80,
                  kShortRanges});
  list.push_back({"ich_rgb12_l28",
                  {ich_config(28, 12, false, 8, 2), ich_config(16, 12, true, 8, 2)},
                  {false, false},
                  {0, 1, 0, 1, 0, 1},
                  Qps::Random,
                  10,
                  20,
                  70,
                  kShortRanges});
  // Exact matches only, so equal colours in a group decide the history order.
  list.push_back({"ich_qp0",
                  {ich_config(16, 8, false, 8, 3), ich_config(20, 10, true, 8, 3)},
                  {false, false},
                  {0, 1, 0, 1},
                  Qps::Zero,
                  5,
                  10,
                  90,
                  kShortRanges});
  // Long first lines with more colours than entries reach the deep history.
  list.push_back({"ich_deep_l1024",
                  {ich_config(1024, 10, false, 8, 1), ich_config(1000, 8, true, 8, 1)},
                  {false, false},
                  {0, 1},
                  Qps::Walk,
                  40,
                  5,
                  80,
                  kAllRanges});
  list.push_back({"ich_off",
                  {ich_config(16, 8, false, 8, 2, false), with_chroma(ich_config(24, 10, true, 8, 2, false), 1)},
                  {false, true},
                  {0, 1, 0, 1},
                  Qps::Random,
                  6,
                  15,
                  80,
                  0});
  list.push_back({"ich_mixed",
                  {ich_config(16, 10, false, 8, 2), with_chroma(ich_config(20, 8, true, 8, 2, false), 2)},
                  {false, true},
                  {0, 1, 0, 0, 1, 0},
                  Qps::Random,
                  7,
                  15,
                  80,
                  kShortRanges});
  return list;
}

// STIMULUS AND EXPECTED CANDIDATES
struct Group {
  Tag tag;
  int frame = 0;
  long index = 0;
  bool ich_on = false;
  std::array<udc::Pixel, udc::kGroupPix> src{};
  std::array<udc::Pixel, udc::kAboveWindow> above{};
  int qp = 0;
  std::array<udc::Pixel, udc::kGroupPix> rec{};
  udc::IchCandidate cand;
  bool hit = false;
};

class IchTest {
 public:
  IchTest(const Scenario& sc, const Args& args, Vudc_ich_tb* top, VerilatedContext* ctx)
      : sc_(sc), args_(args), top_(top), clock_(ctx, top), verdict_("ich/" + sc.name), rng_(args.seed) {}

  int run();

 private:
  void build();
  void code_slice(int frame, int set, int row, int rows);
  udc::Pixel random_colour(const udc::Format& fmt);
  udc::Pixel near(const udc::Format& fmt, const udc::Pixel& colour, int qp);
  void drive_idle();
  void check_cand(uint64_t cycle, long index);
  bool coverage();

  const Scenario& sc_;
  Args args_;
  Vudc_ich_tb* top_;
  Clock<Vudc_ich_tb> clock_;
  Verdict verdict_;
  std::mt19937_64 rng_;
  std::array<udc::Derived, kCfgSets> drv_{};
  std::vector<Group> groups_;
  std::array<long, kNumRanges> range_hits_{};
  std::vector<bool> qp_hit_;
  long hits_ = 0;
  long misses_ = 0;
  long padded_hits_ = 0;
  long invalid_probes_ = 0;
  long repeats_ = 0;
  long triples_ = 0;
  long gated_ = 0;
};

udc::Pixel IchTest::random_colour(const udc::Format& fmt) {
  udc::Pixel p{};
  for (int c = 0; c < udc::kNumComp; ++c) p[c] = static_cast<int>(rng_() % (1u << fmt.cbd[c]));
  return p;
}

// A colour within one step of the error bound of `colour`, inside or just outside it
udc::Pixel IchTest::near(const udc::Format& fmt, const udc::Pixel& colour, int qp) {
  udc::Pixel p = colour;
  if (rng_() % 3 == 0) return p;
  for (int c = 0; c < udc::kNumComp; ++c) {
    const int eb = udc::error_bound(fmt, c, qp);
    const int offset = static_cast<int>(rng_() % (2 * eb + 3)) - eb - 1;
    p[c] = std::clamp(colour[c] + offset, 0, (1 << fmt.cbd[c]) - 1);
  }
  return p;
}

void IchTest::code_slice(int frame, int set, int row, int rows) {
  const udc::Config& cfg = sc_.sets[set];
  const udc::Derived& drv = drv_[set];
  const udc::Format fmt = udc::make_format(cfg);
  const udc::SlicePlan plan = udc::make_slice_plan(cfg, drv, row);
  const std::vector<Tag> tags = slice_tags(drv, plan, set, row, rows);
  const int L = cfg.slice_width;
  const bool ich_on = cfg.ich_en && cfg.chroma == udc::kChroma444;

  // palette of reconstructed colours, black among them to probe invalid entries
  std::vector<udc::Pixel> palette(sc_.palette);
  for (udc::Pixel& p : palette) p = random_colour(fmt);
  palette[0] = udc::Pixel{0, 0, 0};

  udc::History hist;
  std::vector<udc::History> after(drv.Ns);
  std::vector<udc::Pixel> above_line(L);
  std::vector<udc::Pixel> rec_line(L);
  int walk = static_cast<int>(rng_() % (drv.qp_max + 1));
  std::vector<int> deck;

  for (int n = 0; n < drv.Ns; ++n) {
    const Tag& tag = tags[n];
    const int k = tag.group.group;
    const int real = tag.group.last_pix + 1;
    if (k == 0 && tag.group.line > 0) {
      // the line above is the last reconstruction or a line of colours the history never held
      if (rng_() % 2 == 0) {
        above_line = rec_line;
      } else {
        for (udc::Pixel& p : above_line) p = rng_() % 4 == 0 ? palette[rng_() % palette.size()] : random_colour(fmt);
      }
    }

    Group g;
    g.tag = tag;
    g.frame = frame;
    g.index = static_cast<long>(groups_.size());
    g.ich_on = ich_on;
    switch (sc_.qps) {
      case Qps::Random:
        // every QP is dealt in turn, and the lowest ones, where matches are rare, more often
        if (deck.empty()) {
          for (int qp = 0; qp <= drv.qp_max; ++qp) deck.push_back(qp);
          for (int qp = 0; qp < 3; ++qp) deck.push_back(qp);
          std::shuffle(deck.begin(), deck.end(), rng_);
        }
        g.qp = deck.back();
        deck.pop_back();
        break;
      case Qps::Walk:
        walk = std::clamp(walk + static_cast<int>(rng_() % 5) - 2, 0, drv.qp_max);
        g.qp = walk;
        break;
      case Qps::Zero: g.qp = 0; break;
    }
    for (int d = 0; d < udc::kAboveWindow; ++d) {
      const int pos = std::clamp(udc::kGroupPix * k - udc::kAboveOffset + d, 0, L - 1);
      g.above[d] = tag.group.first_line ? random_colour(fmt) : above_line[pos];
    }

    // sources near the palette, the window or the previous pixel, and reconstructions
    std::array<int, udc::kGroupPix> chosen{};
    for (int j = 0; j < real; ++j) {
      const int draw = static_cast<int>(rng_() % 100);
      chosen[j] = -1;
      if (j > 0 && draw < 20) {
        g.src[j] = g.src[j - 1];
        chosen[j] = chosen[j - 1];
      } else if (n < 8 && draw < 40) {
        g.src[j] = palette[0];
        chosen[j] = 0;
      } else if (draw < 70) {
        chosen[j] = static_cast<int>(rng_() % palette.size());
        g.src[j] = near(fmt, palette[chosen[j]], g.qp);
      } else if (draw < 90 && !tag.group.first_line) {
        g.src[j] = near(fmt, g.above[rng_() % udc::kAboveWindow], g.qp);
      } else {
        g.src[j] = random_colour(fmt);
      }
      if (j > 0 && chosen[j] == chosen[j - 1] && chosen[j] >= 0 && rng_() % 2 == 0)
        g.rec[j] = g.rec[j - 1];
      else if (chosen[j] >= 0 && rng_() % 10 < 7)
        g.rec[j] = palette[chosen[j]];
      else
        g.rec[j] = near(fmt, g.src[j], g.qp);
    }
    for (int j = real; j < udc::kGroupPix; ++j) {
      g.src[j] = g.src[real - 1];
      g.rec[j] = random_colour(fmt);  // padding is never stored
    }

    // expected candidate from the model's search over H(n - 4)
    udc::GroupIn in;
    in.qp = g.qp;
    in.first_line = tag.group.first_line;
    in.ich_on = ich_on;
    in.history = n >= udc::kHistoryLag ? &after[n - udc::kHistoryLag] : nullptr;
    for (int c = 0; c < udc::kNumComp; ++c) {
      in.unit[c].present = true;
      in.unit[c].real = real;
      in.unit[c].has_above = !tag.group.first_line;
      for (int j = 0; j < udc::kGroupPix; ++j) in.unit[c].src[j] = g.src[j][c];
      for (int d = 0; d < udc::kAboveWindow; ++d) in.unit[c].above[d] = g.above[d][c];
    }
    g.cand = udc::ich_search(fmt, in);
    g.hit = g.cand.hit && ich_on;

    // coverage
    if (!ich_on && g.cand.hit) ++gated_;
    if (ich_on) {
      if (g.hit) {
        ++hits_;
        qp_hit_[g.qp] = true;
        if (real < udc::kGroupPix) ++padded_hits_;
        for (int j = 0; j < real; ++j) {
          const int index = g.cand.index[j];
          Range range = kIndexZero;
          if (index >= udc::kHistoryHistEntries)
            range = tag.group.first_line ? kIndexDeep : kIndexWindow;
          else if (index >= 8)
            range = kIndexFar;
          else if (index >= 1)
            range = kIndexNear;
          ++range_hits_[range];
        }
      } else {
        ++misses_;
      }
      if (n >= udc::kHistoryLag && n < 2 * udc::kHistoryLag) {
        bool black = false;
        for (int j = 0; j < real; ++j) black = black || g.src[j] == palette[0];
        if (black && !g.hit) ++invalid_probes_;
      }
      if (real >= 2 && g.rec[0] == g.rec[1]) ++repeats_;
      if (real == 3 && g.rec[0] == g.rec[1] && g.rec[1] == g.rec[2]) ++triples_;
    }

    // history after the group, real pixels first to last
    for (int j = 0; j < real; ++j) udc::history_update(hist, g.rec[j]);
    after[n] = hist;
    for (int j = 0; j < real; ++j) rec_line[std::min(udc::kGroupPix * k + j, L - 1)] = g.rec[j];
    groups_.push_back(g);
  }
}

void IchTest::build() {
  for (int s = 0; s < kCfgSets; ++s) drv_[s] = derive_or_die(sc_.sets[s], sc_.name.c_str(), udc::ImplSupports::all());
  int qp_top = 0;
  for (int s = 0; s < kCfgSets; ++s) qp_top = std::max(qp_top, drv_[s].qp_max);
  qp_hit_.assign(qp_top + 1, false);
  for (size_t f = 0; f < sc_.frames.size(); ++f) {
    const int set = sc_.frames[f];
    const udc::Config& cfg = sc_.sets[set];
    const int rows = cfg.pic_height / cfg.slice_height;
    for (int row = 0; row < rows; ++row) code_slice(static_cast<int>(f), set, row, rows);
  }
}

void IchTest::drive_idle() {
  top_->ife_ich_group_valid = 0;
  top_->lbuf_ich_above_valid = 0;
  top_->rc_ich_qp_valid = 0;
  top_->rc_ich_qp = 0;
  top_->pred_ich_rec_valid = 0;
}

// CANDIDATE CHECK
void IchTest::check_cand(uint64_t cycle, long index) {
  if (index < 0) {
    if (top_->ich_pred_cand_valid) verdict_.error(cycle, "candidate without a group");
    return;
  }
  const Group& g = groups_[index];
  const std::string where = " (" + tag_text(g.tag) + ")";
  verdict_.count_check();
  if (!top_->ich_pred_cand_valid) {
    verdict_.mismatch(cycle, index, "ich_pred_cand_valid" + where, 0, 1);
    return;
  }
  const Bits got = from_port(top_->ich_pred_cand);
  const int index_lsb = udc::kGroupPix * kPixelBits;
  const int hit_lsb = index_lsb + udc::kGroupPix * udc::kIchIndexBits;
  verdict_.count_check();
  const int hit = static_cast<int>(got.get(hit_lsb, 1));
  if (hit != g.hit) verdict_.mismatch(cycle, index, "hit" + where, hit, g.hit);
  if (!g.hit || !hit) return;
  for (int j = 0; j < udc::kGroupPix; ++j) {
    const std::string pix = "[" + std::to_string(j) + "]";
    verdict_.count_check();
    const long long got_index = static_cast<long long>(got.get(index_lsb + j * udc::kIchIndexBits, udc::kIchIndexBits));
    if (got_index != g.cand.index[j])
      verdict_.mismatch(cycle, index, "index" + pix + where, got_index, g.cand.index[j]);
    for (int c = 0; c < udc::kNumComp; ++c) {
      verdict_.count_check();
      const long long value = static_cast<long long>(got.get(j * kPixelBits + c * kSampleBits, kSampleBits));
      if (value != g.cand.colour[j][c])
        verdict_.mismatch(cycle, index, "colour" + pix + "[" + std::to_string(c) + "]" + where, value,
                          g.cand.colour[j][c]);
    }
  }
}

// A run that never reached a case it was written for fails.
bool IchTest::coverage() {
  std::vector<std::string> missing;
  for (int r = 0; r < kNumRanges; ++r)
    if ((sc_.ranges >> r & 1u) && range_hits_[r] == 0) missing.push_back(kRangeNames[r]);
  if (sc_.ranges != 0) {
    const int qp_top = sc_.qps == Qps::Zero ? 0 : std::min(drv_[0].qp_max, drv_[1].qp_max);
    for (int qp = 0; qp <= qp_top; ++qp)
      if (!qp_hit_[qp]) missing.push_back("hit at QP " + std::to_string(qp));
    if (padded_hits_ == 0) missing.push_back("hit in a padded group");
    if (invalid_probes_ == 0) missing.push_back("black source against invalid entries");
    if (repeats_ == 0) missing.push_back("two equal colours in a group");
    if (triples_ == 0) missing.push_back("three equal colours in a group");
    if (misses_ == 0) missing.push_back("miss");
  }
  bool gated_set = false;
  for (const int set : sc_.frames) gated_set = gated_set || !sc_.sets[set].ich_en || sc_.sets[set].chroma != 0;
  if (gated_set && gated_ == 0) missing.push_back("candidate held low by the set");
  if (missing.empty()) return true;
  std::string text;
  for (const std::string& item : missing) text += (text.empty() ? "" : ", ") + item;
  verdict_.error(clock_.cycle(), "coverage: never reached " + text);
  return false;
}

// RUN
int IchTest::run() {
  top_->eval();
  check_width("udc_cfg_t", cfg_layout().total(), top_->tb_cfg_bits);
  check_width("udc_gtag_t", tag_layout().total(), top_->tb_tag_bits);
  check_width("udc_ich_cand_t", 1 + udc::kGroupPix * (udc::kIchIndexBits + kPixelBits), top_->tb_cand_bits);
  build();

  Bits cfg_bits(kCfgSets * cfg_layout().total());
  for (int s = 0; s < kCfgSets; ++s) {
    udc::Config packed = sc_.sets[s];
    if (sc_.force_ich[s]) packed.ich_en = true;
    pack_cfg(cfg_bits, s, packed, drv_[s]);
  }
  to_port(top_->cfg_sets, cfg_bits);

  drive_idle();
  top_->ife_ich_group = {};
  top_->cfg_sets_load = 0;
  top_->rst_n = 0;
  for (int i = 0; i < 16; ++i) {
    clock_.settle();
    clock_.edge();
  }
  top_->rst_n = 1;
  // the sets stay constant, so their registers load on every cycle after reset
  top_->cfg_sets_load = (1u << kCfgSets) - 1;
  for (int i = 0; i < 10; ++i) {
    clock_.settle();
    clock_.edge();
  }

  const long total = static_cast<long>(groups_.size());
  long next = 0;
  long earliest = static_cast<long>(clock_.cycle());
  std::map<uint64_t, long> window_due;
  std::map<uint64_t, long> qp_due;
  std::map<uint64_t, long> cand_due;
  std::map<uint64_t, long> rec_due;
  const uint64_t limit = args_.max_cycles ? args_.max_cycles : static_cast<uint64_t>(total) * 40 + 5000;
  Bits group_bits(kTagBits + udc::kGroupPix * kPixelBits);
  Bits window_bits(udc::kAboveWindow * kPixelBits);
  Bits rec_bits(udc::kGroupPix * kPixelBits);

  while (next < total || !rec_due.empty() || !cand_due.empty()) {
    const uint64_t cycle = clock_.cycle();
    if (cycle > limit) {
      verdict_.error(cycle, "watchdog");
      break;
    }
    drive_idle();

    // GROUP ISSUE
    if (next < total && static_cast<long>(cycle) >= earliest) {
      const Group& g = groups_[next];
      pack_group(group_bits, g.tag, g.src);
      top_->ife_ich_group_valid = 1;
      to_port(top_->ife_ich_group, group_bits);
      window_due[cycle + 2] = next;
      qp_due[cycle + 3] = next;
      cand_due[cycle + 4] = next;
      rec_due[cycle + 7] = next;

      // front-end cadence, with the shortest line change most of the time
      earliest = static_cast<long>(cycle) + group_spacing(g.tag.group, sc_.short_percent, sc_.gap_percent, rng_);
      ++next;
    }

    // WINDOW, QP AND RECONSTRUCTION
    auto window = window_due.find(cycle);
    if (window != window_due.end()) {
      const Group& g = groups_[window->second];
      pack_pixels(window_bits, g.above);
      top_->lbuf_ich_above_valid = 1;
      to_port(top_->lbuf_ich_above, window_bits);
      window_due.erase(window);
    }
    auto qp = qp_due.find(cycle);
    if (qp != qp_due.end()) {
      top_->rc_ich_qp_valid = 1;
      top_->rc_ich_qp = static_cast<uint8_t>(groups_[qp->second].qp);
      qp_due.erase(qp);
    }
    auto rec = rec_due.find(cycle);
    if (rec != rec_due.end()) {
      const Group& g = groups_[rec->second];
      pack_pixels(rec_bits, g.rec);
      top_->pred_ich_rec_valid = 1;
      top_->pred_ich_rec_tag = pack_tag(g.tag);
      to_port(top_->pred_ich_rec_pix, rec_bits);
      rec_due.erase(rec);
    }

    clock_.settle();
    auto cand = cand_due.find(cycle);
    if (cand != cand_due.end()) {
      check_cand(cycle, cand->second);
      cand_due.erase(cand);
    } else {
      check_cand(cycle, -1);
    }
    clock_.edge();
    if (clock_.assertion_failed()) {
      verdict_.error(cycle, "assertion failed in a bound checker");
      break;
    }
    if (verdict_.failed() && !args_.verbose) break;
  }
  if (!verdict_.failed()) coverage();

  std::string note = std::to_string(total) + " groups, " + std::to_string(hits_) + " hits, " +
                     std::to_string(misses_) + " misses, by range";
  for (long count : range_hits_) note += " " + std::to_string(count);
  verdict_.note(note);
  return verdict_.finish();
}

}  // namespace

int main(int argc, char** argv) {
  return run_scenario_main<Vudc_ich_tb, IchTest>(argc, argv, "ich", scenarios());
}
