#include <algorithm>
#include <cstdio>
#include <functional>
#include <random>
#include <sstream>
#include <string>
#include <vector>

#include "udc_model.h"

namespace {

int g_passed = 0;
int g_failed = 0;

void report(const std::string& name, bool ok, const std::string& detail = "") {
  if (ok) {
    ++g_passed;
  } else {
    ++g_failed;
    std::printf("FAIL %s %s\n", name.c_str(), detail.c_str());
  }
}

// CONTENT
enum class Content { Random, Flat, Gradient, Mixed, Periodic };

const char* content_name(Content c) {
  switch (c) {
    case Content::Random: return "random";
    case Content::Flat: return "flat";
    case Content::Gradient: return "gradient";
    case Content::Mixed: return "mixed";
    case Content::Periodic: return "periodic";
  }
  return "?";
}

udc::Picture make_picture(const udc::Config& cfg, Content content, unsigned seed) {
  std::mt19937 rng(seed);
  const int top = (1 << cfg.bpc) - 1;
  std::uniform_int_distribution<int> any(0, top);
  udc::Picture pic;
  pic.resize(cfg.pic_width, cfg.pic_height);
  const std::array<int, 3> flat = {any(rng), any(rng), any(rng)};

  std::vector<udc::Pixel> palette(5);
  for (auto& p : palette) p = {any(rng), any(rng), any(rng)};
  std::vector<udc::Pixel> motif(7 + static_cast<int>(seed % 11));
  for (auto& p : motif) p = {any(rng), any(rng), any(rng)};

  for (int y = 0; y < pic.height; ++y) {
    for (int x = 0; x < pic.width; ++x) {
      for (int c = 0; c < udc::kNumComp; ++c) {
        int v = 0;
        const int gradient = ((x * 7 + y * 3 + c * 50) * (top + 1) / 1024) % (top + 1);
        switch (content) {
          case Content::Random: v = any(rng); break;
          case Content::Flat: v = flat[c]; break;
          case Content::Gradient: v = gradient; break;
          case Content::Mixed: {
            const int region = ((x / 40) + (y / 8) * 3) % 6;
            switch (region) {
              case 0: v = any(rng); break;
              case 1: v = flat[c]; break;
              case 2: v = gradient; break;
              case 3: v = palette[((x / 2) * 5 + y) % palette.size()][c]; break;
              case 4: v = motif[x % motif.size()][c]; break;
              default: v = std::min(top, gradient + (any(rng) & 3)); break;
            }
            break;
          }
          case Content::Periodic: v = motif[(x + y / 2) % motif.size()][c]; break;
        }
        pic.at(x, y, c) = static_cast<uint16_t>(v);
      }
    }
  }
  return pic;
}

// ROUND TRIP
struct RunStats {
  std::array<long, 4> modes{};
  long bp_repeat = 0;
  long stuffed = 0;
};

bool round_trip(const std::string& name, const udc::Config& cfg, Content content, unsigned seed,
                RunStats* stats = nullptr, const udc::Readings& read = udc::Readings{}) {
  const udc::Picture pic = make_picture(cfg, content, seed);
  const udc::EncodeResult enc = udc::encode(cfg, pic, udc::ImplSupports::all(), read);
  if (enc.status != udc::Status::Ok) {
    report(name, false, std::string("configuration rejected: ") + udc::status_name(enc.status));
    return false;
  }
  const udc::CheckReport run = udc::check_encode(cfg, enc, pic);
  udc::DecodeOptions opt;
  opt.read = read;
  const udc::DecodeResult dec = udc::decode(enc.stream.data(), enc.stream.size(), opt);
  const udc::CheckReport cmp = udc::compare_decode(enc, dec);
  std::string detail;
  for (const auto& msg : run.messages) detail += "\n  run: " + msg;
  for (const auto& msg : cmp.messages) detail += "\n  decode: " + msg;
  const bool ok = run.failures == 0 && cmp.failures == 0;
  report(name, ok, detail);
  if (stats) {
    for (const auto& slice : enc.slices) {
      for (const auto& tr : slice.groups) {
        ++stats->modes[static_cast<int>(tr.mode)];
        stats->bp_repeat += tr.mode == udc::Mode::Bp && tr.bp.repeat;
        stats->stuffed += tr.stuff > 0;
      }
    }
  }
  return ok;
}

udc::Config base_config(int L, int m, int sh, int rows, int bpc, int chroma, bool ycbcr, int bpp16) {
  udc::Config cfg;
  cfg.slice_width = L;
  cfg.pic_width = m * L;
  cfg.slice_height = sh;
  cfg.pic_height = sh * rows;
  cfg.bpc = bpc;
  cfg.chroma = chroma;
  cfg.ycbcr = ycbcr;
  cfg.bpp16 = bpp16;
  return cfg;
}

// Lowest rate from bpp16 up that the configuration accepts
bool settle_rate(udc::Config& cfg) {
  for (; cfg.bpp16 <= udc::kMaxBpp16; ++cfg.bpp16) {
    udc::Derived drv;
    if (udc::derive(cfg, drv, udc::ImplSupports::all()) == udc::Status::Ok) return true;
  }
  return false;
}

std::string cfg_name(const udc::Config& cfg, Content content) {
  std::ostringstream os;
  os << "L" << cfg.slice_width << "_m" << cfg.pic_width / cfg.slice_width << "_h" << cfg.pic_height << "_bpc"
     << cfg.bpc << "_" << (cfg.ycbcr ? "ycc" : "rgb") << (cfg.chroma == 0 ? "444" : cfg.chroma == 1 ? "422" : "420")
     << "_bpp" << cfg.bpp16 << (cfg.ich_en ? "_ich" : "") << (cfg.bp_en ? "_bp" : "") << "_" << content_name(content);
  return os.str();
}

// DERIVED VALUES
void test_derived() {
  {
    udc::Config cfg = base_config(1024, 4, 16, 4, 10, udc::kChroma444, false, 128);
    udc::Derived d;
    const udc::Status st = udc::derive(cfg, d);
    const bool ok = st == udc::Status::Ok && d.G == 342 && d.chunk_size == 1024 && d.B == 8192 && d.rq == 23 &&
                    d.rr == 326 && d.Ns == 5472 && d.SB == 131072 && d.qp_max == 18 && d.max_se == 43 &&
                    d.X == 174 && d.M == 15 && d.Xs == 8 && d.s_min == 17 && d.dlim == 776 && d.Dmax == 2176 &&
                    d.Drb == 436 && d.J == 4 && d.K == 420 && d.BS == 9660 && d.D == 2176 && d.Bint == 6144 &&
                    d.lag == 15610 && d.T[0] == 603 && d.T[14] == 9056;
    report("derive_L1024_m4_bpc10_bpp8", ok, udc::derived_text(cfg, d));
    const udc::DerivedRegs regs = udc::derived_registers(d);
    report("derive_registers", regs.chunk == (1024u | (342u << 16)) && regs.rate == (23u | (326u << 16)) &&
                                   regs.delay == (436u | (4u << 10) | (420u << 16)) &&
                                   regs.mux == (15u | (43u << 8) | (174u << 16)) && regs.latency == 2176 &&
                                   regs.buffer == 9660 && regs.lag == 15610 && regs.deal == 776 &&
                                   regs.slice == 131072);
  }
  {
    udc::Config cfg = base_config(16, 1, 16, 1, 8, udc::kChroma444, false, 128);
    udc::Derived d;
    const udc::Status st = udc::derive(cfg, d);
    const bool ok = st == udc::Status::Ok && d.G == 6 && d.chunk_size == 16 && d.rq == 21 && d.rr == 2 &&
                    d.max_se == 35 && d.X == 150 && d.M == 13 && d.Xs == 8 && d.Drb == 22 && d.J == 2 && d.K == 8 &&
                    d.BS == 168 && d.D == 160 && d.lag == 31828;
    report("derive_L16_m1_bpc8_bpp8", ok, udc::derived_text(cfg, d));
    // maxSe has no BP term, so BP_EN leaves every derived value as it is
    cfg.bp_en = true;
    udc::Derived with_bp;
    report("derive_L16_bp_same_values", udc::derive(cfg, with_bp, udc::ImplSupports::all()) == udc::Status::Ok &&
                                            with_bp.max_se == 35 && with_bp.X == 150 && with_bp.K == d.K &&
                                            with_bp.D == d.D);
  }
  {
    udc::Config cfg = base_config(16, 1, 16, 1, 8, udc::kChroma444, false, 96);
    udc::Derived d;
    report("derive_L16_bpp6_forced_size", udc::derive(cfg, d) == udc::Status::ForcedSize);
  }

  // status codes and their order
  struct Case {
    const char* name;
    std::function<void(udc::Config&)> edit;
    udc::Status expect;
  };
  const std::vector<Case> cases = {
      {"code1_width_step", [](udc::Config& c) { c.slice_width = 18; c.pic_width = 18; }, udc::Status::SliceWidth},
      {"code1_width_small", [](udc::Config& c) { c.slice_width = 12; c.pic_width = 12; }, udc::Status::SliceWidth},
      {"code1_before_code3", [](udc::Config& c) { c.slice_width = 1028; c.pic_width = 1028; c.slice_height = 4; },
       udc::Status::SliceWidth},
      {"code2_pic_width", [](udc::Config& c) { c.pic_width = 5 * c.slice_width; }, udc::Status::PicWidth},
      {"code3_slice_height", [](udc::Config& c) { c.slice_height = 65; c.pic_height = 65; }, udc::Status::SliceHeight},
      {"code4_pic_height", [](udc::Config& c) { c.pic_height = c.slice_height * 2 + 1; }, udc::Status::PicHeight},
      {"code4_zero_height", [](udc::Config& c) { c.pic_height = 0; }, udc::Status::PicHeight},
      {"code5_bpc", [](udc::Config& c) { c.bpc = 9; }, udc::Status::Bpc},
      {"code6_rgb422", [](udc::Config& c) { c.chroma = udc::kChroma422; }, udc::Status::Format},
      {"code6_reserved", [](udc::Config& c) { c.ycbcr = true; c.chroma = udc::kChromaReserved; }, udc::Status::Format},
      {"code7_bpp_low", [](udc::Config& c) { c.bpp16 = 95; }, udc::Status::Bpp},
      {"code7_bpp_high", [](udc::Config& c) { c.bpp16 = 193; }, udc::Status::Bpp},
      {"code6_before_code7", [](udc::Config& c) { c.chroma = udc::kChroma420; c.bpp16 = 20; }, udc::Status::Format},
      {"code8_422_odd_groups",
       [](udc::Config& c) {
         c.slice_width = 20;
         c.pic_width = 20;
         c.ycbcr = true;
         c.chroma = udc::kChroma422;
         c.bpp16 = 96;
       },
       udc::Status::ForcedSize},
      {"code9_gap", [](udc::Config& c) { c.gap = 2000; }, udc::Status::Latency},
      {"code6_ich_422", [](udc::Config& c) { c.ycbcr = true; c.chroma = udc::kChroma422; c.ich_en = true; },
       udc::Status::Format},
      {"code6_bp_420", [](udc::Config& c) { c.ycbcr = true; c.chroma = udc::kChroma420; c.bp_en = true; },
       udc::Status::Format},
      {"code6_tools_before_code7",
       [](udc::Config& c) {
         c.ycbcr = true;
         c.chroma = udc::kChroma420;
         c.ich_en = true;
         c.bp_en = true;
         c.bpp16 = 20;
       },
       udc::Status::Format},
      {"code0_ich", [](udc::Config& c) { c.ich_en = true; }, udc::Status::Ok},
      {"code0_bp_ich", [](udc::Config& c) { c.bp_en = true; c.ich_en = true; }, udc::Status::Ok},
      {"code0_422", [](udc::Config& c) { c.ycbcr = true; c.chroma = udc::kChroma422; }, udc::Status::Ok},
      {"code0_420", [](udc::Config& c) { c.ycbcr = true; c.chroma = udc::kChroma420; }, udc::Status::Ok},
      {"code0_ycbcr444", [](udc::Config& c) { c.ycbcr = true; }, udc::Status::Ok},
  };
  for (const Case& cs : cases) {
    udc::Config cfg;  // register reset values
    cs.edit(cfg);
    udc::Derived d;
    const udc::Status st = udc::derive(cfg, d);
    report(std::string("status_") + cs.name, st == cs.expect,
           std::string("got ") + udc::status_name(st) + " expected " + udc::status_name(cs.expect));
  }

  // slice at QPmax against SB - X: 56 groups of 17 bits and 150 bits of reserve exceed 8 x 120
  {
    udc::Config cfg = base_config(20, 1, 8, 1, 8, udc::kChroma444, true, 96);
    udc::Derived d;
    udc::Readings literal;
    literal.slice_budget_check = false;
    report("status_code8_slice_budget", udc::derive(cfg, d) == udc::Status::ForcedSize && d.slice_min == 952);
    report("status_code8_slice_budget_off", udc::derive(cfg, d, udc::ImplSupports{}, literal) == udc::Status::Ok);
  }

  // code 8 over the rate range at L = 16: rq = floor(B / 6) against Smin = 17
  bool sweep_ok = true;
  for (int bpp16 = udc::kMinBpp16; bpp16 <= udc::kMaxBpp16; ++bpp16) {
    udc::Config cfg = base_config(16, 1, 16, 1, 8, udc::kChroma444, false, bpp16);
    udc::Derived d;
    const udc::Status st = udc::derive(cfg, d);
    // 96 groups of 17 bits at QPmax plus the 150-bit mux reserve must fit the slice
    const int chunk = (16 * bpp16 + 127) / 128;
    const bool forced = (8 * chunk) / 6 < 17 || 8 * chunk * 16 - 150 < 96 * 17;
    sweep_ok = sweep_ok && ((st == udc::Status::ForcedSize) == forced);
  }
  report("derive_code8_rate_sweep", sweep_ok);
}

// RATE CONTROLLER UNDER RANDOM SIZES
void test_rate_controller() {
  std::mt19937 rng(7);
  const int widths[] = {16, 20, 64, 1024};
  for (int L : widths) {
    for (int bpc : {8, 12}) {
      udc::Config cfg = base_config(L, 1, 8, 1, bpc, udc::kChroma444, false, 96);
      if (!settle_rate(cfg)) {
        report("rc_random_L" + std::to_string(L), false, "no valid rate");
        continue;
      }
      udc::Derived drv;
      udc::derive(cfg, drv, udc::ImplSupports::all());
      const udc::SlicePlan plan = udc::make_slice_plan(cfg, drv, 0);
      const udc::Format fmt = udc::make_format(cfg);
      bool ok = true;
      for (int trial = 0; trial < 20 && ok; ++trial) {
        udc::RateController rc(cfg, drv, plan);
        for (int n = 0; n < drv.Ns; ++n) {
          const bool flat = rng() % 4 == 0;
          const int qp = rc.request_qp(n, flat);
          const int hi = udc::smax(fmt, plan.layout[n], qp);
          const int size = trial % 2 ? hi : 1 + static_cast<int>(rng() % static_cast<unsigned>(hi));
          rc.report_size(n, size);
          ok = ok && qp >= 0 && qp <= drv.qp_max && rc.C(n) <= rc.cap(n) && rc.C(n) >= rc.R(n - drv.K);
        }
        ok = ok && rc.C(drv.Ns - 1) <= drv.SB - drv.X;
      }
      report("rc_random_L" + std::to_string(L) + "_bpc" + std::to_string(bpc), ok);
    }
  }
}

// MUX REQUEST RULE
void test_mux() {
  udc::MuxRequester mux(7u, 35);
  const std::vector<int> first = mux.start();
  const std::vector<int> expect_first = {0, 0, 0, 1, 1, 1, 2, 2, 2};
  const std::vector<int> second = mux.after_group({20, 5, 5}, false);
  const std::vector<int> expect_second = {0};
  const std::vector<int> third = mux.after_group({30, 40, 5}, false);
  const std::vector<int> expect_third = {0, 0, 1, 1};
  report("mux_request_rule", first == expect_first && second == expect_second && third == expect_third &&
                                 !mux.underflow());

  udc::MuxRequester sub(3u, 66);
  const std::vector<int> start = sub.start();
  report("mux_420_inactive", start == std::vector<int>({0, 0, 0, 0, 0, 1, 1, 1, 1, 1}));
}

// GROUP LOOP SPOT CHECKS
void test_group_loop() {
  udc::Config cfg = base_config(16, 1, 16, 1, 8, udc::kChroma444, true, 128);
  const udc::Format fmt = udc::make_format(cfg);
  udc::GroupIn in;
  in.qp = 0;
  for (int c = 0; c < udc::kNumComp; ++c) {
    in.unit[c].present = true;
    in.unit[c].ss = c;
    in.unit[c].left = 100;
    in.unit[c].src = {100, 101, 99};
  }
  const udc::GroupOut out = udc::code_group(fmt, in);
  // residuals 0, 1, -1: rsize 2, width 2, luma 1 + (11 1 0) + 6 = 11, chroma (11 0) + 6 = 9
  const bool ok = out.mode == udc::Mode::Map && out.rsize[0] == 2 && out.width[1] == 2 && out.prefix[2] == 2 &&
                  out.ss_len[0] == 11 && out.ss_len[1] == 9 && out.size == 29 && out.rec[0][1] == 101;
  report("group_map_sizes", ok);

  udc::GroupIn mid = in;
  mid.qp = 14;  // QPmax at 8 bits: midpoint widths 1
  mid.unit[0].src = {0, 255, 0};
  const udc::GroupOut mo = udc::code_group(fmt, mid);
  report("group_qpmax_size", mo.size <= 17 && mo.size_mid == 17);

  auto bits_of = [](const std::vector<uint8_t>& v) {
    std::string text;
    for (uint8_t b : v) text += b ? '1' : '0';
    return text;
  };

  // flag 0, prefix 1110, residuals 00 01 11; chroma prefix 110 and residuals
  {
    const udc::GroupBits bits = udc::group_bits(fmt, in, out, 0);
    report("bits_map", bits_of(bits[0]) == "01110000111" && bits_of(bits[1]) == "110000111",
           bits_of(bits[0]) + " " + bits_of(bits[1]));
    const udc::GroupBits stuffed = udc::group_bits(fmt, in, out, 3);
    report("bits_stuffing", bits_of(stuffed[0]) == "01110000111000" && bits_of(stuffed[2]) == "110000111");
  }

  // midpoint at QPmax: 100, one bit per sample, chroma padded to 5
  {
    udc::GroupIn g = in;
    g.qp = 14;
    g.unit[0].src = {0, 255, 0};
    const udc::GroupOut o = udc::code_group(fmt, g);
    const udc::GroupBits bits = udc::group_bits(fmt, g, o, 0);
    report("bits_midpoint", o.mode == udc::Mode::Mid && bits_of(bits[0]) == "0100010" &&
                                bits_of(bits[1]) == "00000" && o.size == 17 && o.rec[0][1] == 192,
           bits_of(bits[0]) + " " + bits_of(bits[1]));
  }

  // BP with vector 5 and zero residuals: 10110, 00010, prefix 0
  {
    udc::GroupIn g = in;
    g.bp = {true, 5, false};
    for (int c = 0; c < udc::kNumComp; ++c) {
      g.unit[c].pos = 9;
      for (int j = 0; j < udc::kGroupPix; ++j) {
        g.bp_left[udc::kBpMaxVector - 5 + j][c] = 50 + j;
        g.unit[c].src[j] = 50 + j;
      }
    }
    const udc::GroupOut o = udc::code_group(fmt, g);
    const udc::GroupBits bits = udc::group_bits(fmt, g, o, 0);
    report("bits_bp", o.mode == udc::Mode::Bp && bits_of(bits[0]) == "010110000100" && bits_of(bits[2]) == "00000" &&
                          o.size == 22,
           bits_of(bits[0]));
    udc::Readings other;
    other.bp_vector_before_prefix = false;
    report("bits_bp_other_reading", bits_of(udc::group_bits(fmt, g, o, 0, other)[0]) == "010110000010");
    g.bp.repeat = true;
    const udc::GroupOut r = udc::code_group(fmt, g);
    report("bits_bp_repeat", bits_of(udc::group_bits(fmt, g, r, 0)[0]) == "0101110" && r.size == 17);
  }

  // Lowest BP QP: the largest BP luma unit, counted over every width and predicted size, must fit
  // in 4 x bpc + 3 from that QP up, and the model's own size of the widest BP group must agree.
  for (int bpc : {8, 10, 12}) {
    udc::Config dc = base_config(64, 1, 8, 1, bpc, udc::kChroma444, false, 128);
    const udc::Format dfmt = udc::make_format(dc);
    const int limit = 4 * bpc + 3;
    int lowest = -1;
    bool sizes_ok = true;
    for (int qp = 2 * (bpc - 1); qp >= 0; --qp) {
      const int mw = udc::mid_width(dfmt, 0, qp);
      int worst = 0;
      for (int field : {5, 10})
        for (int pse = 0; pse <= mw; ++pse)
          for (int w = pse; w <= mw; ++w) {
            const int p = w - pse;
            worst = std::max(worst, 1 + field + (p == 0 ? 1 : p + 2) + 3 * w);
          }
      if (worst > limit) break;
      lowest = qp;

      // residuals -2^(mw - 1) against a full-scale reference, zero chroma residuals
      udc::GroupIn g;
      g.qp = qp;
      g.bp = {true, udc::kBpMinVector, false};
      const int top = (1 << bpc) - 1;
      for (int c = 0; c < udc::kNumComp; ++c) {
        g.unit[c].present = true;
        g.unit[c].ss = c;
        g.unit[c].pos = 30;
        for (int j = 0; j < udc::kGroupPix; ++j) {
          g.bp_left[udc::kBpMaxVector - udc::kBpMinVector + j][c] = c == 0 ? top : 7;
          g.unit[c].src[j] = c == 0 ? (1 << (bpc - 1)) - 1 : 7;
        }
      }
      const udc::GroupOut o = udc::code_group(dfmt, g);
      sizes_ok = sizes_ok && o.p_allowed && o.size_p - 2 * udc::kMinUnitBits == worst;
    }
    report("bp_lowest_qp_bpc" + std::to_string(bpc), lowest == udc::kBpMinQp && sizes_ok,
           "lowest " + std::to_string(lowest));
  }

  // ICH from history entries 1, 0, 0
  {
    udc::History h;
    udc::history_update(h, {200, 10, 30});
    udc::history_update(h, {7, 8, 9});
    udc::GroupIn g = in;
    g.ich_on = true;
    g.first_line = true;
    g.history = &h;
    const udc::Pixel px[3] = {{200, 10, 30}, {7, 8, 9}, {7, 8, 9}};
    for (int c = 0; c < udc::kNumComp; ++c)
      for (int j = 0; j < udc::kGroupPix; ++j) g.unit[c].src[j] = px[j][c];
    const udc::GroupOut o = udc::code_group(fmt, g);
    const udc::GroupBits bits = udc::group_bits(fmt, g, o, 0);
    report("bits_ich", o.mode == udc::Mode::Ich && bits_of(bits[0]) == "0101000001" && bits_of(bits[1]) == "00000" &&
                           o.size == 20 && o.rec[1][0] == 10,
           bits_of(bits[0]));
  }

  udc::History hist;
  udc::history_update(hist, {1, 2, 3});
  udc::history_update(hist, {4, 5, 6});
  udc::history_update(hist, {1, 2, 3});
  report("history_move_to_front",
         hist.valid[0] && hist.valid[1] && !hist.valid[2] && hist.colour[0] == udc::Pixel({1, 2, 3}) &&
             hist.colour[1] == udc::Pixel({4, 5, 6}));
}

// BLOCK PREDICTION DECISION
// Decision input for group n at k of a line; above is the reconstructed line above
udc::BpIn bp_input(const udc::Format& fmt, const std::vector<udc::Pixel>& line, const std::vector<udc::Pixel>& above,
                   int k, int qp, bool first_line) {
  udc::BpIn in;
  in.k = k;
  in.fmt = fmt;
  in.qp = qp;
  in.first_line = first_line;
  const int i2 = udc::kGroupPix * (k - 2);
  const int L = static_cast<int>(line.size());
  for (int idx = 0; idx < udc::kBpMaxVector + udc::kGroupPix; ++idx) {
    const int pos = i2 - udc::kBpMaxVector + idx;
    if (pos >= 0) in.src[idx] = line[static_cast<size_t>(pos)];
  }
  for (int t = 0; t < udc::kGroupPix + 1; ++t) in.above[t] = above[static_cast<size_t>(std::clamp(i2 - 1 + t, 0, L - 1))];
  for (int c = 0; c < udc::kNumComp; ++c) in.mid[c] = udc::midpoint(fmt, c);
  return in;
}

// CRAFTED STREAMS
// Stream bits of substream-0 bits first .. first + count - 1 of a group, empty when a word is
// missing. The slice must be the frame's only one, so its mux words follow the header in order.
std::vector<long> ss0_stream_bits(const udc::SliceResult& slice, const udc::GroupTrace& group, int first, int count) {
  long ss0_bit = first;
  for (int n = 0; n < group.tag.n; ++n) ss0_bit += slice.groups[static_cast<size_t>(n)].ss_len[0];

  std::vector<long> at;
  for (int b = 0; b < count; ++b) {
    const long bit = ss0_bit + b;
    size_t word = 0;
    while (word < slice.words.size() &&
           (slice.words[word].ss != 0 || slice.words[word].index != bit / udc::kMuxWordBits))
      ++word;
    if (word == slice.words.size()) return {};
    at.push_back(8L * udc::kHeaderBytes + static_cast<long>(word) * udc::kMuxWordBits + bit % udc::kMuxWordBits);
  }
  return at;
}

int read_field(const std::vector<uint8_t>& stream, const std::vector<long>& at) {
  int value = 0;
  for (const long bit : at) value = 2 * value + ((stream[static_cast<size_t>(bit / 8)] >> (7 - bit % 8)) & 1);
  return value;
}

std::vector<uint8_t> write_field(std::vector<uint8_t> stream, const std::vector<long>& at, int value) {
  const int width = static_cast<int>(at.size());
  for (int b = 0; b < width; ++b) {
    const long bit = at[static_cast<size_t>(b)];
    const uint8_t mask = static_cast<uint8_t>(0x80u >> (bit % 8));
    uint8_t& byte = stream[static_cast<size_t>(bit / 8)];
    byte = (value >> (width - 1 - b)) & 1 ? byte | mask : byte & ~mask;
  }
  return stream;
}

// Rewrites the 10 110 of a new vector to 10 111 and expects the decoder to reject the slice
// at that group. The decoder stops at the mode field, so the old vector bits behind it are
// never read. The stream as coded must decode, and a later group of the line must code 10 111.
void check_repeat_rejected(const std::string& name, const udc::EncodeResult& enc, const udc::GroupTrace* target,
                           const std::string& missing) {
  if (enc.status != udc::Status::Ok || target == nullptr) {
    report(name, false, missing);
    return;
  }
  const udc::SliceResult& slice = enc.slices.front();
  const std::vector<long> mode_field = ss0_stream_bits(slice, *target, 1, 5);
  if (mode_field.empty()) {
    report(name, false, "mode field of group " + std::to_string(target->tag.n) + " not in the slice's words");
    return;
  }

  bool repeat_later = false;
  for (const udc::GroupTrace& tr : slice.groups)
    repeat_later = repeat_later || (tr.tag.line == target->tag.line && tr.tag.n > target->tag.n &&
                                    tr.mode == udc::Mode::Bp && tr.bp.repeat);
  const udc::DecodeResult as_coded = udc::decode(enc.stream.data(), enc.stream.size());
  const std::vector<uint8_t> repeat = write_field(enc.stream, mode_field, 0b10111);
  const udc::DecodeResult dec = udc::decode(repeat.data(), repeat.size());

  const std::string where = "slice row 0 column 0 group " + std::to_string(target->tag.n) + ": ";
  const int code = read_field(enc.stream, mode_field);
  const bool ok = code == 0b10110 && repeat_later && as_coded.ok && udc::compare_decode(enc, as_coded).failures == 0 &&
                  !dec.ok && dec.error == where + "BP repeat without an earlier BP group in the line" &&
                  dec.out.width == 0;
  report(name, ok,
         "line " + std::to_string(target->tag.line) + " group " + std::to_string(target->tag.group) +
             ", mode field " + std::to_string(code) + ", later 10 111 " + std::to_string(repeat_later) +
             ", as coded '" + as_coded.error + "', rewritten '" + dec.error + "'");
}

void test_bp_decision() {
  const udc::Config cfg = base_config(64, 1, 8, 1, 10, udc::kChroma444, false, 128);
  const udc::Format fmt = udc::make_format(cfg);

  // estimates: steps 7 and 8 at QP 14, none at QP 0
  report("bp_estimate_exact", udc::bp_estimate(fmt, 14, {0, 0, 0}, 2, false) == 15 &&
                                  udc::bp_estimate(fmt, 14, {0, 0, 0}, 12, false) == 22);
  report("bp_estimate_rounding", udc::bp_estimate(fmt, 14, {63, 127, 0}, 2, false) == 15 &&
                                     udc::bp_estimate(fmt, 14, {64, 128, 0}, 2, false) == 8 + 7 + 5 &&
                                     udc::bp_estimate(fmt, 14, {200, 0, 0}, 2, false) == 11 + 5 + 5);
  report("bp_estimate_qp0", udc::bp_estimate(fmt, 0, {1, 2047, 0}, 2, false) == 8 + 37 + 5);
  report("bp_estimate_block", udc::bp_estimate(fmt, 0, {1, 2047, 0}, 7, true) == 16 + 49 + 5 &&
                                  udc::bp_estimate(fmt, 14, {0, 0, 0}, 7, true) == 17);

  // period 5 with large steps, line above flat, so MAP misses by about full scale
  const std::array<int, 5> pattern = {0, 1023, 0, 1023, 500};
  std::vector<udc::Pixel> line(64);
  for (int p = 0; p < 64; ++p) {
    const int v = pattern[static_cast<size_t>(p % 5)];
    line[static_cast<size_t>(p)] = {v, 2 * v, 2047 - 2 * v};
  }
  const std::vector<udc::Pixel> flat(64, udc::Pixel{512, 1024, 1024});

  // the same period at a tenth of the amplitude, and a line above that swings full scale
  std::vector<udc::Pixel> small(64);
  std::vector<udc::Pixel> wild(64);
  for (int p = 0; p < 64; ++p) {
    const int v = pattern[static_cast<size_t>(p % 5)] / 10;
    small[static_cast<size_t>(p)] = {512 + v, 1024 + 2 * v, 1024 - 2 * v};
    wild[static_cast<size_t>(p)] = p % 2 ? udc::Pixel{1023, 2047, 2047} : udc::Pixel{0, 0, 0};
  }

  // line start, then v = 3 only, then the exact vector 5 wins twice, enters and stays
  {
    udc::BpState state;
    state.won = true;
    state.vector = 3;
    state.on = true;
    bool ok = !udc::bp_decide(bp_input(fmt, line, flat, 2, 16, false), state).use && !state.won && !state.on;
    ok = ok && !udc::bp_decide(bp_input(fmt, line, flat, 3, 16, false), state).use && !state.won;
    int last = 0;
    for (int k = 4; k < 21 && ok; ++k) {
      udc::BpIn in = bp_input(fmt, line, flat, k, 16, false);
      in.last_vector = last;
      const udc::BpChoice ch = udc::bp_decide(in, state);
      ok = state.won && ch.use == (k > 4) && (!ch.use || ch.vector == 5) && ch.repeat == (k > 5);
      if (ch.use) last = ch.vector;
    }
    report("bp_decide_run_from_line_start", ok);
  }

  // small steps: MAP's residuals quantize to 0 at QP 16 (15 bits), a new vector (22) loses,
  // a running one (17) wins at the margin
  {
    udc::BpState state;
    udc::bp_decide(bp_input(fmt, small, flat, 10, 16, false), state);
    const bool fresh = state.won;
    state = {true, 5, true};
    const bool running = udc::bp_decide(bp_input(fmt, small, flat, 10, 16, false), state).use;
    state = {true, 10, true};
    const bool other = udc::bp_decide(bp_input(fmt, small, flat, 10, 16, false), state).use || state.won;
    report("bp_decide_new_against_running", !fresh && running && !other);
  }

  // on a first line MAP predicts from the left neighbour and ignores the line above
  {
    udc::BpState state;
    udc::bp_decide(bp_input(fmt, small, wild, 10, 16, false), state);
    const bool below = state.won;
    state = udc::BpState{};
    udc::bp_decide(bp_input(fmt, small, wild, 10, 16, true), state);
    report("bp_decide_first_line", below && !state.won);
  }

  // group n - 2 at QP 0: the vector still wins
  {
    udc::BpState state;
    udc::bp_decide(bp_input(fmt, line, flat, 10, 0, false), state);
    report("bp_decide_qp0", state.won);
  }

  // the encoder codes a chosen group below QPbp with MAP and keeps the run
  {
    udc::Config pc = base_config(96, 1, 8, 1, 10, udc::kChroma444, false, 192);
    pc.bp_en = true;
    udc::Picture pic;
    pic.resize(pc.pic_width, pc.pic_height);
    for (int y = 0; y < pc.pic_height; ++y)
      for (int x = 0; x < pc.pic_width; ++x)
        for (int c = 0; c < udc::kNumComp; ++c) pic.at(x, y, c) = (pattern[static_cast<size_t>(x % 5)] * (c + 1)) % 1024;
    const udc::EncodeResult enc = udc::encode(pc, pic);
    long gated = 0;
    long bp = 0;
    bool gated_ok = true;
    for (const udc::SliceResult& s : enc.slices)
      for (const udc::GroupTrace& tr : s.groups) {
        bp += tr.mode == udc::Mode::Bp;
        if (!tr.bp_gated) continue;
        ++gated;
        gated_ok = gated_ok && tr.qp < udc::kBpMinQp && tr.mode != udc::Mode::Bp;
      }
    const udc::DecodeResult dec = udc::decode(enc.stream.data(), enc.stream.size());
    report("bp_encode_periodic", enc.status == udc::Status::Ok && dec.ok && bp > 0 && gated_ok &&
                                     udc::compare_decode(enc, dec).failures == 0,
           "bp " + std::to_string(bp) + " gated " + std::to_string(gated));
  }

  // period 5 at full scale, every QP at least QPbp
  {
    udc::Config pc = base_config(64, 1, 8, 1, 10, udc::kChroma444, false, 192);
    pc.bp_en = true;
    pc.first_line_offset = 0;
    pc.flat_qp = udc::kBpMinQp;
    for (int& qp : pc.qp_table) qp = std::max(qp, udc::kBpMinQp);
    udc::Picture pic;
    pic.resize(pc.pic_width, pc.pic_height);
    for (int y = 0; y < pc.pic_height; ++y)
      for (int x = 0; x < pc.pic_width; ++x)
        for (int c = 0; c < udc::kNumComp; ++c)
          pic.at(x, y, c) = (pattern[static_cast<size_t>(x % 5)] * (c + 1)) % 1024;
    const udc::EncodeResult enc = udc::encode(pc, pic);
    const udc::SliceResult& slice = enc.slices.front();

    // A vector rewritten to i + 1 reaches before the line and fails the slice, i itself still decodes.
    {
      // first BP group whose vector field can hold i + 1
      const udc::GroupTrace* target = nullptr;
      for (const udc::GroupTrace& tr : slice.groups) {
        if (tr.mode == udc::Mode::Bp && !tr.bp.repeat && udc::kGroupPix * tr.tag.group < udc::kBpMaxVector) {
          target = &tr;
          break;
        }
      }

      // vector after the flatness flag and 10 110
      const std::vector<long> field =
          target ? ss0_stream_bits(slice, *target, 6, udc::kBpVectorBits) : std::vector<long>{};

      bool ok = enc.status == udc::Status::Ok && !field.empty();
      std::string detail = "no BP group with a vector field near the line start";
      if (ok) {
        const int code = read_field(enc.stream, field);
        const int start = udc::kGroupPix * target->tag.group;
        const std::vector<uint8_t> at_start = write_field(enc.stream, field, start - udc::kBpMinVector);
        const std::vector<uint8_t> before = write_field(enc.stream, field, start + 1 - udc::kBpMinVector);
        const udc::DecodeResult start_dec = udc::decode(at_start.data(), at_start.size());
        const udc::DecodeResult before_dec = udc::decode(before.data(), before.size());
        const std::string where = "slice row 0 column 0 group " + std::to_string(target->tag.n) + ": ";
        ok = code == target->bp.vector - udc::kBpMinVector && start_dec.ok && !before_dec.ok &&
             before_dec.error == where + "BP vector reaches before the line" && before_dec.out.width == 0;
        detail = "group " + std::to_string(target->tag.n) + " at " + std::to_string(start) + ", vector field " +
                 std::to_string(code) + ", error '" + before_dec.error + "'";
      }
      report("decode_rejects_bp_before_line", ok, detail);
    }

    // A line's first BP group on the vector that ended an earlier line. Only the line start
    // makes its 10 111 invalid.
    const udc::GroupTrace* target = nullptr;
    int earlier_vector = 0;
    int line_vector = 0;
    for (const udc::GroupTrace& tr : slice.groups) {
      if (tr.tag.group == 0) {
        if (line_vector != 0) earlier_vector = line_vector;
        line_vector = 0;
      }
      if (tr.mode != udc::Mode::Bp) continue;
      if (!target && line_vector == 0 && tr.bp.vector == earlier_vector) target = &tr;
      line_vector = tr.bp.vector;
    }
    check_repeat_rejected("decode_rejects_bp_repeat_line_start", enc, target,
                          "no line whose first BP vector ended an earlier line");
  }

  // Flat groups take QP 5 and the others at least 6. On a period of 9 pixels with two flat
  // groups, a run on v = 9 is chosen for the flat groups below QPbp, which are coded with MAP,
  // and the next group is the first of the line coded in BP mode.
  {
    udc::Config pc = base_config(64, 1, 8, 1, 10, udc::kChroma444, true, 192);
    pc.bp_en = true;
    pc.first_line_offset = 0;
    pc.flat_qp = udc::kBpMinQp - 1;
    for (int& qp : pc.qp_table) qp = std::max(qp, udc::kBpMinQp);
    const std::array<int, 9> period = {500, 504, 508, 506, 502, 498, 500, 540, 520};
    udc::Picture pic;
    pic.resize(pc.pic_width, pc.pic_height);
    for (int y = 0; y < pc.pic_height; ++y)
      for (int x = 0; x < pc.pic_width; ++x)
        for (int c = 0; c < udc::kNumComp; ++c) pic.at(x, y, c) = period[static_cast<size_t>(x % 9)];
    const udc::EncodeResult enc = udc::encode(pc, pic);

    // first group of a line coded in BP mode after MAP groups chosen for BP
    const udc::GroupTrace* target = nullptr;
    bool gated = false;
    bool coded = false;
    for (const udc::GroupTrace& tr : enc.slices.front().groups) {
      if (tr.tag.group == 0) gated = coded = false;
      if (!target && tr.mode == udc::Mode::Bp && gated && !coded) target = &tr;
      gated = gated || (tr.bp_gated && tr.mode == udc::Mode::Map);
      coded = coded || tr.mode == udc::Mode::Bp;
    }
    check_repeat_rejected("decode_rejects_bp_repeat_after_gated", enc, target,
                          "no line that codes BP only after groups chosen below QPbp");
  }
}

// HEADER, PACKETS AND BEATS
void test_framing() {
  udc::Config cfg = base_config(72, 2, 8, 2, 8, udc::kChroma444, true, 136);
  cfg.first_line_offset = -3;
  const udc::Picture pic = make_picture(cfg, Content::Mixed, 11);
  const udc::EncodeResult enc = udc::encode(cfg, pic);
  if (enc.status != udc::Status::Ok) {
    report("framing_config", false, udc::status_name(enc.status));
    return;
  }
  const auto& h = enc.stream;
  const bool header_ok = h[0] == 0x55 && h[1] == 0x44 && h[2] == 0x43 && h[3] == 0x45 && h[4] == 1 && h[5] == 4 &&
                         h[6] == 8 && h[7] == 2 && h[8] == 144 && h[9] == 0 && h[10] == 16 && h[12] == 72 &&
                         h[14] == 8 && h[15] == 136 && h[16] == 77 && h[17] == 0 && h[18] == enc.drv.Drb &&
                         h[20] == enc.drv.K && h[22] == enc.drv.M && h[23] == 2 && h[24] == 0xfd && h[25] == 2 &&
                         h[26] == enc.drv.J && h[27] == 0 && h[28] == 0 && h[43] == 16 && h[44] == 16 && h[58] == 240 && h[59] == 0 && h[63] == 0;
  report("header_bytes", header_ok);

  // packet of picture line 9: chunk 1 of slice row 1, column 0 then column 1
  const udc::Packet& pkt = enc.packets[1 + 9];
  const size_t chunk = 77;
  bool packet_ok = pkt.length == 2 * chunk;
  for (size_t b = 0; b < chunk && packet_ok; ++b) {
    packet_ok = h[pkt.offset + b] == enc.slices[2].bytes[chunk + b] &&
                h[pkt.offset + chunk + b] == enc.slices[3].bytes[chunk + b];
  }
  report("packet_order", packet_ok);

  const std::vector<udc::Beat> beats = udc::to_beats(enc.stream, enc.packets);
  const bool beats_ok = beats.size() == 8 + 16 * 20 && beats[0].user && !beats[1].user && beats[7].last &&
                        beats[7].keep == 0xff && !beats[8].user && beats[27].last && beats[27].keep == 0x03 && !beats[26].last &&
                        (beats[8].data & 0xff) == h[64];
  report("output_beats", beats_ok);
}

// ENCODE AND DECODE
void test_round_trips() {
  const Content contents[] = {Content::Random, Content::Flat, Content::Gradient, Content::Mixed};
  struct Fmt {
    int chroma;
    bool ycbcr;
  };
  const Fmt formats[] = {{udc::kChroma444, false}, {udc::kChroma444, true}, {udc::kChroma422, true},
                         {udc::kChroma420, true}};
  RunStats tool_stats;
  unsigned seed = 1;
  std::vector<std::string> not_applicable;

  // formats, depths, tools and contents
  for (int bpc : {8, 10, 12}) {
    for (const Fmt& f : formats) {
      for (int tools = 0; tools < 2; ++tools) {
        if (tools && f.chroma != udc::kChroma444) continue;
        for (Content content : contents) {
          for (int L : {16, 20, 1024}) {
            const int rows = L == 1024 ? 1 : 2;
            udc::Config cfg = base_config(L, 1, 8, rows, bpc, f.chroma, f.ycbcr, L == 1024 ? 128 : 96);
            cfg.ich_en = tools == 1;
            cfg.bp_en = tools == 1;
            if (!settle_rate(cfg)) {
              cfg.bp_en = false;
              cfg.bpp16 = udc::kMinBpp16;
              if (!settle_rate(cfg)) {
                cfg.bpp16 = 0;
                if (content == Content::Random) not_applicable.push_back(cfg_name(cfg, content));
                continue;
              }
            }
            round_trip(cfg_name(cfg, content), cfg, content, seed++, tools && f.chroma == 0 ? &tool_stats : nullptr);
          }
        }
      }
    }
  }
  // Periodic pictures with the tools on, where BP pays for its mode bits, on seeds of their own
  unsigned periodic_seed = 1000;
  for (int bpc : {8, 10, 12}) {
    for (const bool ycbcr : {false, true}) {
      for (int L : {16, 20, 1024}) {
        const int rows = L == 1024 ? 1 : 2;
        udc::Config cfg = base_config(L, 1, 8, rows, bpc, udc::kChroma444, ycbcr, L == 1024 ? 128 : 96);
        cfg.ich_en = true;
        cfg.bp_en = true;
        if (!settle_rate(cfg)) continue;
        round_trip(cfg_name(cfg, Content::Periodic), cfg, Content::Periodic, periodic_seed++, &tool_stats);
      }
    }
  }
  for (const std::string& name : not_applicable) std::printf("no valid rate, not run: %s\n", name.c_str());
  report("tools_exercised_ich", tool_stats.modes[static_cast<int>(udc::Mode::Ich)] > 0);
  report("tools_exercised_bp", tool_stats.modes[static_cast<int>(udc::Mode::Bp)] > 0);
  report("tools_exercised_bp_repeat", tool_stats.bp_repeat > 0);

  // rate sweep with fractional rates
  RunStats rate_stats;
  for (int bpp16 : {96, 101, 117, 128, 139, 150, 165, 171, 186, 192}) {
    for (Content content : {Content::Random, Content::Mixed}) {
      udc::Config cfg = base_config(1024, 2, 8, 2, 10, udc::kChroma444, false, bpp16);
      cfg.ich_en = true;
      cfg.bp_en = true;
      round_trip(cfg_name(cfg, content), cfg, content, seed++, &rate_stats);
      udc::Config sub = base_config(1024, 1, 8, 1, 8, udc::kChroma420, true, bpp16);
      round_trip(cfg_name(sub, content), sub, content, seed++, &rate_stats);
    }
  }
  for (int bpp16 : {96, 133, 155, 192}) {
    udc::Config cfg = base_config(20, 1, 8, 2, 8, udc::kChroma444, true, bpp16);
    if (settle_rate(cfg)) round_trip(cfg_name(cfg, Content::Random), cfg, Content::Random, seed++, &rate_stats);
  }
  report("stuffing_exercised", rate_stats.stuffed > 0);

  // four columns, taller slices, odd 4:2:0 height
  {
    udc::Config cfg = base_config(256, 4, 16, 2, 10, udc::kChroma444, false, 128);
    cfg.ich_en = true;
    cfg.bp_en = true;
    round_trip(cfg_name(cfg, Content::Mixed), cfg, Content::Mixed, seed++);
  }
  for (int L : {20, 28, 1024}) {
    udc::Config cfg = base_config(L, 1, 9, 3, 8, udc::kChroma420, true, 96);
    if (settle_rate(cfg)) {
      round_trip("odd_height_" + cfg_name(cfg, Content::Mixed), cfg, Content::Mixed, seed++);
    } else {
      report("odd_height_L" + std::to_string(L), false, "no valid rate");
    }
  }
  {
    udc::Config cfg = base_config(20, 1, 9, 1, 10, udc::kChroma422, true, 96);
    if (settle_rate(cfg)) round_trip("odd_slice_" + cfg_name(cfg, Content::Gradient), cfg, Content::Gradient, seed++);
  }

  // rate control options
  {
    udc::Config cfg = base_config(64, 2, 8, 2, 8, udc::kChroma444, false, 104);
    cfg.first_line_offset = -4;
    cfg.flat_qp = 0;
    cfg.flat_threshold = 8;
    cfg.qp_table = {31, 31, 3, 3, 5, 5, 8, 8, 9, 9, 10, 11, 12, 13, 14, 14};
    cfg.thresh_frac = {0, 0, 10, 30, 60, 90, 120, 150, 170, 180, 200, 210, 230, 250, 255};
    if (settle_rate(cfg)) round_trip("rc_options_" + cfg_name(cfg, Content::Mixed), cfg, Content::Mixed, seed++);
  }

  // framing error padding
  {
    udc::Config cfg = base_config(64, 1, 8, 2, 10, udc::kChroma444, false, 128);
    const udc::Picture pic = udc::pad_from(cfg, make_picture(cfg, Content::Random, 99), 5, 13);
    const udc::EncodeResult enc = udc::encode(cfg, pic);
    const udc::CheckReport run = udc::check_encode(cfg, enc, pic);
    const udc::DecodeResult dec = udc::decode(enc.stream.data(), enc.stream.size());
    report("framing_padding", run.failures == 0 && udc::compare_decode(enc, dec).failures == 0);
  }

  // other readings of open points
  for (int variant = 0; variant < 4; ++variant) {
    udc::Readings read;
    if (variant == 0) read.bp_vector_before_prefix = false;
    if (variant == 2) read.s_min_actual_groups = false;
    if (variant == 3) read.sadmap_group_left = false;
    udc::Config cfg = base_config(1024, 1, 8, 1, 8, variant == 2 ? udc::kChroma420 : udc::kChroma444,
                                  variant != 3, 128);
    cfg.ich_en = variant != 2;
    cfg.bp_en = variant != 2;
    if (variant == 1) {
      // The maxSe reading of BP_EN went with the BP term, so this run keeps its set only
      cfg.chroma = udc::kChroma422;
      cfg.ycbcr = true;
      cfg.ich_en = false;
      cfg.bp_en = false;
    }
    round_trip("reading_" + std::to_string(variant) + "_" + cfg_name(cfg, Content::Mixed), cfg, Content::Mixed,
               seed++, nullptr, read);
  }

  // decoder rejects a damaged header
  {
    udc::Config cfg = base_config(64, 1, 8, 1, 8, udc::kChroma444, false, 128);
    const udc::EncodeResult enc = udc::encode(cfg, make_picture(cfg, Content::Random, 5));
    std::vector<uint8_t> bad = enc.stream;
    bad[20] ^= 1;  // K
    report("decode_rejects_header", !udc::decode(bad.data(), bad.size()).ok &&
                                        udc::decode(enc.stream.data(), enc.stream.size()).ok);
  }

  // decoder rejects a credit moved into Drb, with Drb + J and K consistent
  {
    udc::Config cfg = base_config(256, 4, 16, 4, 10, udc::kChroma444, false, 128);
    const udc::EncodeResult enc = udc::encode(cfg, make_picture(cfg, Content::Gradient, 6));
    std::vector<uint8_t> bad = enc.stream;
    const int drb = bad[18] | (bad[19] << 8);
    const int k = bad[20] | (bad[21] << 8);
    const int credit = bad[26];
    bad[18] = static_cast<uint8_t>(drb + credit);
    bad[19] = static_cast<uint8_t>((drb + credit) >> 8);
    bad[20] = static_cast<uint8_t>(k + credit);
    bad[21] = static_cast<uint8_t>((k + credit) >> 8);
    bad[26] = 0;
    const udc::DecodeResult res = udc::decode(bad.data(), bad.size());
    report("decode_rejects_moved_credit",
           credit > 0 && !res.ok && res.error.find("disagree") != std::string::npos &&
               udc::decode(enc.stream.data(), enc.stream.size()).ok,
           "J " + std::to_string(credit) + ": " + res.error);
  }
}

// RANDOM CONFIGURATIONS
void test_random_configs() {
  std::mt19937 rng(2024);
  const Content contents[] = {Content::Random, Content::Flat, Content::Gradient, Content::Mixed};
  int run = 0;
  int tries = 0;
  while (run < 60 && tries < 5000) {
    ++tries;
    udc::Config cfg;
    cfg.slice_width = 16 + 4 * static_cast<int>(rng() % 253);
    if (rng() % 3 == 0) cfg.slice_width = 16 + 4 * static_cast<int>(rng() % 10);
    const int m = 1 + static_cast<int>(rng() % 4);
    cfg.pic_width = m * cfg.slice_width;
    cfg.slice_height = 8 + static_cast<int>(rng() % 5);
    cfg.pic_height = cfg.slice_height * (1 + static_cast<int>(rng() % 2));
    cfg.bpc = 8 + 2 * static_cast<int>(rng() % 3);
    cfg.chroma = static_cast<int>(rng() % 3);
    cfg.ycbcr = cfg.chroma != udc::kChroma444 || rng() % 2;
    cfg.bpp16 = udc::kMinBpp16 + static_cast<int>(rng() % 97);
    cfg.ich_en = cfg.chroma == udc::kChroma444 && rng() % 2;
    cfg.bp_en = cfg.chroma == udc::kChroma444 && rng() % 2;
    cfg.gap = rng() % 4 == 0 ? static_cast<int>(rng() % 8) : 0;
    cfg.flat_qp = static_cast<int>(rng() % 8);
    cfg.first_line_offset = static_cast<int>(rng() % 9) - 4;
    if (static_cast<long>(cfg.pic_width) * cfg.pic_height > 200000) continue;
    udc::Derived drv;
    if (udc::derive(cfg, drv, udc::ImplSupports::all()) != udc::Status::Ok) continue;
    const Content content = contents[rng() % 4];
    round_trip("fuzz" + std::to_string(run) + "_" + cfg_name(cfg, content), cfg, content, 1000 + run);
    ++run;
  }
  report("fuzz_found_configs", run == 60);
}

}  // namespace

int main() {
  test_derived();
  test_rate_controller();
  test_mux();
  test_group_loop();
  test_bp_decision();
  test_framing();
  test_round_trips();
  test_random_configs();
  std::printf("%d passed, %d failed\n", g_passed, g_failed);
  return g_failed == 0 ? 0 : 1;
}
