#include <algorithm>
#include <cstdio>
#include <sstream>

#include "udc_model.h"

namespace udc {

namespace {

int ceil_div(long a, long b) { return static_cast<int>((a + b - 1) / b); }

int asr(int x, int s) { return x >= 0 ? (x >> s) : -((-x + (1 << s) - 1) >> s); }

bool chroma_supported(int chroma, const ImplSupports& impl) {
  switch (chroma) {
    case kChroma444: return impl.chroma444;
    case kChroma422: return impl.chroma422;
    case kChroma420: return impl.chroma420;
    default: return false;
  }
}

// STATUS CODES 1 TO 7
Status check_programmed(const Config& cfg) {
  const int L = cfg.slice_width;
  if (L % kSliceWidthStep != 0 || L < kMinSliceWidth || L > kMaxSliceWidth) return Status::SliceWidth;
  bool width_ok = false;
  for (int m = 1; m <= kMaxSliceCols; ++m) width_ok = width_ok || cfg.pic_width == m * L;
  if (!width_ok) return Status::PicWidth;
  if (cfg.slice_height < kMinSliceHeight || cfg.slice_height > kMaxSliceHeight) return Status::SliceHeight;
  if (cfg.pic_height <= 0 || cfg.pic_height % cfg.slice_height != 0) return Status::PicHeight;
  if (cfg.bpc != 8 && cfg.bpc != 10 && cfg.bpc != 12) return Status::Bpc;
  if (cfg.chroma < kChroma444 || cfg.chroma > kChroma420) return Status::Format;
  if (!cfg.ycbcr && cfg.chroma != kChroma444) return Status::Format;
  if (cfg.chroma != kChroma444 && (cfg.ich_en || cfg.bp_en)) return Status::Format;
  if (cfg.bpp16 < kMinBpp16 || cfg.bpp16 > kMaxBpp16) return Status::Bpp;
  return Status::Ok;
}

// Smin over the group types of the configured picture
int forced_size(const Config& cfg, const Derived& drv, const Format& fmt) {
  std::vector<LineCarry> kinds;
  if (cfg.chroma == kChroma420) {
    kinds.push_back({true, false});
    kinds.push_back({false, true});
    bool odd_last = cfg.pic_height % 2 == 1;
    if (odd_last || !drv.read.s_min_actual_groups) kinds.push_back({true, true});
  } else {
    kinds.push_back({true, true});
  }
  int worst = 0;
  for (const LineCarry& carry : kinds)
    for (int k = 0; k < drv.G; ++k)
      worst = std::max(worst, smax(fmt, group_layout(fmt, drv, cfg.slice_width, k, carry), drv.qp_max));
  return worst;
}

// Largest slice at QPmax over the slice rows
// Every value up to Smin
void derive_basics(const Config& cfg, Derived& drv) {
  const Format fmt = make_format(cfg);
  const int L = cfg.slice_width;
  drv.m = cfg.pic_width / L;
  drv.G = ceil_div(L, kGroupPix);
  drv.Gc = ceil_div(L / 2, kGroupPix);
  drv.chunk_size = ceil_div(static_cast<long>(L) * cfg.bpp16, 128);
  drv.B = 8 * drv.chunk_size;
  drv.rq = drv.B / drv.G;
  drv.rr = drv.B - drv.rq * drv.G;
  drv.group_rate_max = ceil_div(drv.B, drv.G);
  drv.Ns = drv.G * cfg.slice_height;
  drv.SB = drv.B * cfg.slice_height;
  drv.qp_max = 2 * (cfg.bpc - 1);
  drv.A = cfg.chroma == kChroma420 ? 2 : 3;
  drv.ich_on = cfg.ich_en && cfg.chroma == kChroma444;
  drv.bp_on = cfg.bp_en && cfg.chroma == kChroma444;

  int max_se = 4 * cfg.bpc + 3;
  max_se = std::max(max_se, cfg.chroma == kChroma420 ? 8 * cfg.bpc + 2 : 4 * cfg.bpc + 1);
  max_se = std::max(max_se, drv.group_rate_max);
  drv.max_se = max_se;
  drv.X = drv.A * (kMuxWordBits + max_se - 1);
  drv.M = ceil_div(kMuxWordBits + max_se - 1, kMinUnitBits) + 3;
  drv.Xs = ceil_div(drv.X, drv.rq);
  drv.s_min = forced_size(cfg, drv, fmt);
  drv.slice_min = drv.m > 1 ? drv.G * drv.s_min : drv.Ns * drv.s_min;
  drv.dlim = ceil_div((drv.m - 1) * L, drv.m) + kDealMargin;
  drv.Dmax = 2 * L + 128;
  drv.Bint = ceil_div((drv.m - 1) * drv.chunk_size, drv.m) * 8;
}

void derive_delays(const Config& cfg, Derived& drv, int drb) {
  drv.Drb = drb;
  drv.K = drb - drv.M - 1;
  drv.BS = drv.K * drv.rq;
  for (int i = 0; i < kNumThresholds; ++i) drv.T[i] = (cfg.thresh_frac[i] * drv.BS) >> kThreshFracShift;
  drv.D = latency_for(drv, drb, cfg.gap);
  drv.lag = kRbufBits - (drv.group_rate_max * (drb + drv.Xs + drv.J + 1) + drv.X + drv.Bint + 64);
}

bool forced_size_fails(const Derived& drv) {
  if (drv.s_min > drv.rq) return true;
  const int budget = drv.m > 1 ? drv.B : drv.SB;
  return drv.read.slice_budget_check && drv.slice_min > budget - drv.X;
}

bool delays_ok(const Derived& drv, int drb) {
  const int k = drb - drv.M - 1;
  return drb >= 0 && drb < drv.Ns && k >= 1 && k * drv.rq >= drv.X;
}

}  // namespace

const char* status_name(Status status) {
  static const char* const names[] = {"ok",          "slice_width",  "pic_width", "slice_height",
                                      "pic_height",  "bpc",          "format",    "bpp",
                                      "forced_size", "latency",      "rate_buffer", "unsupported"};
  int code = static_cast<int>(status);
  return code >= 0 && code <= 11 ? names[code] : "?";
}

const char* mode_name(Mode mode) {
  switch (mode) {
    case Mode::Map: return "map";
    case Mode::Bp: return "bp";
    case Mode::Mid: return "mid";
    case Mode::Ich: return "ich";
  }
  return "?";
}

int credit_for(const Derived& drv, int drb0) {
  return std::clamp(drb0 - drv.M - 1 - std::max(1, drv.Xs), 0, kCreditMax);
}

int latency_for(const Derived& drv, int drb, int gap) {
  const int span = drb + drv.Xs + drv.J;
  return drv.dlim + kPipeCycles + 3 * span + gap * (span / drv.G + 2);
}

// DERIVATION
Status derive(const Config& cfg, Derived& drv, const ImplSupports& impl, const Readings& read) {
  drv = Derived{};
  drv.read = read;
  drv.status = check_programmed(cfg);
  if (drv.status != Status::Ok) return drv.status;

  derive_basics(cfg, drv);
  if (forced_size_fails(drv)) return drv.status = Status::ForcedSize;

  int drb = -1;
  for (int cand = 0; latency_for(drv, cand, cfg.gap) <= drv.Dmax; ++cand) drb = cand;

  // credit only from the slack above the smallest valid K, so no configuration stops validating
  drv.J = credit_for(drv, drb);
  drb -= drv.J;
  derive_delays(cfg, drv, std::max(drb, 0));
  if (drb < 0 || !delays_ok(drv, drb)) return drv.status = Status::Latency;
  if (drv.lag < 0) return drv.status = Status::RateBuffer;

  const bool unsupported = !chroma_supported(cfg.chroma, impl) || (cfg.ich_en && !impl.ich) ||
                           (cfg.bp_en && !impl.bp);
  if (unsupported) return drv.status = Status::Unsupported;
  return drv.status;
}

Status derive_with_drb(const Config& cfg, int drb, int credit, Derived& drv, const Readings& read) {
  drv = Derived{};
  drv.read = read;
  drv.status = check_programmed(cfg);
  if (drv.status != Status::Ok) return drv.status;

  derive_basics(cfg, drv);
  if (forced_size_fails(drv)) return drv.status = Status::ForcedSize;

  if (credit < 0 || credit > kCreditMax) return drv.status = Status::Latency;
  drv.J = credit;
  derive_delays(cfg, drv, drb);
  if (!delays_ok(drv, drb) || latency_for(drv, drb, 0) > drv.Dmax) return drv.status = Status::Latency;
  if (drv.lag < 0) return drv.status = Status::RateBuffer;
  return drv.status;
}

DerivedRegs derived_registers(const Derived& drv) {
  auto field = [](int value, int width, int lsb) {
    return (static_cast<uint32_t>(value) & ((1u << width) - 1)) << lsb;
  };
  DerivedRegs regs;
  regs.status_code = static_cast<uint32_t>(drv.status);
  regs.chunk = field(drv.chunk_size, 11, 0) | field(drv.G, 9, 16);
  regs.rate = field(drv.rq, 6, 0) | field(drv.rr, 9, 16);
  regs.delay = field(drv.Drb, 10, 0) | field(drv.J, 3, 10) | field(drv.K, 10, 16);
  regs.mux = field(drv.M, 5, 0) | field(drv.max_se, 7, 8) | field(drv.X, 9, 16);
  regs.latency = field(drv.D, 12, 0);
  regs.buffer = field(drv.BS, 16, 0);
  regs.lag = field(drv.lag, 17, 0);
  regs.deal = field(drv.dlim, 10, 0);
  regs.slice = field(drv.SB, 20, 0);
  return regs;
}

std::string derived_text(const Config& cfg, const Derived& drv) {
  std::ostringstream os;
  os << "status " << static_cast<int>(drv.status) << " (" << status_name(drv.status) << ")\n";
  os << "m " << drv.m << "\nG " << drv.G << "\nGc " << drv.Gc << "\nchunk_size " << drv.chunk_size
     << "\nB " << drv.B << "\nrq " << drv.rq << "\nrr " << drv.rr << "\nNs " << drv.Ns << "\nSB "
     << drv.SB << "\nQPmax " << drv.qp_max << "\nA " << drv.A << "\nmaxSe " << drv.max_se << "\nX "
     << drv.X << "\nM " << drv.M << "\nXs " << drv.Xs << "\nSmin " << drv.s_min << "\nslice_min "
     << drv.slice_min << "\ndlim " << drv.dlim
     << "\nDmax " << drv.Dmax << "\nDrb " << drv.Drb << "\nJ " << drv.J << "\nK " << drv.K << "\nBS " << drv.BS << "\nT";
  for (int t : drv.T) os << " " << t;
  os << "\nD " << drv.D << "\nBint " << drv.Bint << "\nlag " << drv.lag << "\nich_on " << drv.ich_on
     << "\nbp_on " << drv.bp_on << "\ngap " << cfg.gap << "\n";
  const DerivedRegs regs = derived_registers(drv);
  char line[160];
  std::snprintf(line, sizeof line,
                "DRV_CHUNK 0x%08x\nDRV_RATE 0x%08x\nDRV_DELAY 0x%08x\nDRV_MUX 0x%08x\nDRV_LATENCY 0x%08x\n",
                regs.chunk, regs.rate, regs.delay, regs.mux, regs.latency);
  os << line;
  std::snprintf(line, sizeof line, "DRV_BUFFER 0x%08x\nDRV_LAG 0x%08x\nDRV_DEAL 0x%08x\nDRV_SLICE 0x%08x\n",
                regs.buffer, regs.lag, regs.deal, regs.slice);
  os << line;
  return os.str();
}

// FORMAT
Format make_format(const Config& cfg) {
  Format fmt;
  fmt.bpc = cfg.bpc;
  fmt.chroma = cfg.chroma;
  fmt.rgb = !cfg.ycbcr;
  fmt.cbd = {cfg.bpc, cfg.bpc + (fmt.rgb ? 1 : 0), cfg.bpc + (fmt.rgb ? 1 : 0)};
  fmt.active_mask = cfg.chroma == kChroma420 ? 3u : 7u;
  return fmt;
}

int quant_shift(const Format& fmt, int c, int qp) {
  if (c == 0) return qp >> 1;
  return ((qp + 1) >> 1) + fmt.cbd[c] - fmt.bpc;
}

int mid_width(const Format& fmt, int c, int qp) { return fmt.cbd[c] - quant_shift(fmt, c, qp); }

int error_bound(const Format& fmt, int c, int qp) {
  const int s = quant_shift(fmt, c, qp);
  return s > 0 ? 1 << (s - 1) : 0;
}

int midpoint(const Format& fmt, int c) { return 1 << (fmt.cbd[c] - 1); }

int residual_size(int q) {
  if (q == 0) return 0;
  int w = 1;
  while (q < -(1 << (w - 1)) || q > (1 << (w - 1)) - 1) ++w;
  return w;
}

std::array<int, 3> rgb_error_bound(const Format& fmt, int qp) {
  const int eb0 = error_bound(fmt, 0, qp);
  const int eb1 = error_bound(fmt, 1, qp);
  const int eb2 = error_bound(fmt, 2, qp);
  const int et = eb0 + (eb2 + 1) / 2;
  const int eg = eb2 + et;
  const int eb = et + (eb1 + 1) / 2;
  const int er = eb + eb1;
  return {er, eg, eb};
}

// COLOUR TRANSFORM
Pixel rgb_to_coded(const Pixel& rgb, int bpc) {
  const int co = rgb[0] - rgb[2];
  const int t = rgb[2] + asr(co, 1);
  const int cg = rgb[1] - t;
  const int y = t + asr(cg, 1);
  return {y, co + (1 << bpc), cg + (1 << bpc)};
}

Pixel coded_to_rgb(const Pixel& coded, int bpc) {
  const int co = coded[1] - (1 << bpc);
  const int cg = coded[2] - (1 << bpc);
  const int t = coded[0] - asr(cg, 1);
  const int g = cg + t;
  const int b = t - asr(co, 1);
  const int r = b + co;
  const int top = (1 << bpc) - 1;
  return {std::clamp(r, 0, top), std::clamp(g, 0, top), std::clamp(b, 0, top)};
}

// GROUP LAYOUT
LineCarry line_carry(const Config& cfg, int pic_line) {
  if (cfg.chroma != kChroma420) return {true, true};
  const bool last_odd = cfg.pic_height % 2 == 1 && pic_line == cfg.pic_height - 1;
  return {pic_line % 2 == 0 || last_odd, pic_line % 2 == 1 || last_odd};
}

GroupLayout group_layout(const Format& fmt, const Derived& drv, int slice_width, int k, LineCarry carry) {
  GroupLayout lay;
  const int G = drv.G;
  lay.real_pix = std::min(kGroupPix, slice_width - kGroupPix * k);

  UnitPlace luma;
  luma.present = true;
  luma.ss = 0;
  luma.start = kGroupPix * k;
  luma.real = lay.real_pix;
  luma.line_len = slice_width;
  luma.len_min = kMinUnitBits;
  lay.unit[0] = luma;

  if (fmt.chroma == kChroma444) {
    for (int c = 1; c < kNumComp; ++c) {
      lay.unit[c] = luma;
      lay.unit[c].ss = c;
    }
    return lay;
  }

  const int chroma_len = slice_width / 2;
  const int Gc = drv.Gc;
  auto place = [&](int c, int u) {
    UnitPlace unit;
    unit.present = true;
    unit.ss = fmt.chroma == kChroma420 ? 1 : c;
    unit.start = kGroupPix * u;
    unit.real = std::min(kGroupPix, chroma_len - kGroupPix * u);
    unit.line_len = chroma_len;
    unit.len_min = kMinSubUnitBits;
    lay.unit[c] = unit;
  };
  if (carry.cb && k % 2 == 0 && k / 2 < Gc) place(1, k / 2);
  if (carry.cr) {
    if (k % 2 == 1 && (k - 1) / 2 < Gc) {
      place(2, (k - 1) / 2);
    } else if (k == G - 1 && 2 * (Gc - 1) + 1 > G - 1) {
      place(2, Gc - 1);
    }
  }
  return lay;
}

int smax(const Format& fmt, const GroupLayout& layout, int qp) {
  int total = std::max(kMinUnitBits, 1 + 3 + kGroupPix * mid_width(fmt, 0, qp));
  for (int c = 1; c < kNumComp; ++c) {
    const UnitPlace& unit = layout.unit[c];
    if (unit.present) total += std::max(unit.len_min, kGroupPix * mid_width(fmt, c, qp));
  }
  return total;
}

SlicePlan make_slice_plan(const Config& cfg, const Derived& drv, int row) {
  const Format fmt = make_format(cfg);
  SlicePlan plan;
  const int height = cfg.slice_height;
  plan.row = row;
  plan.G = drv.G;
  plan.Ns = drv.Ns;
  plan.carry.resize(height);
  plan.above_line.resize(height);
  std::array<int, kNumComp> latest = {-1, -1, -1};
  for (int l = 0; l < height; ++l) {
    plan.carry[l] = line_carry(cfg, row * height + l);
    plan.above_line[l] = latest;
    latest[0] = l;
    if (plan.carry[l].cb) latest[1] = l;
    if (plan.carry[l].cr) latest[2] = l;
  }

  plan.layout.resize(drv.Ns);
  plan.r.resize(drv.Ns);
  plan.R.resize(drv.Ns);
  plan.Z.resize(drv.Ns);
  plan.cap.resize(drv.Ns);
  int total = 0;
  for (int l = 0; l < height; ++l) {
    int acc = 0;
    for (int k = 0; k < drv.G; ++k) {
      const int n = l * drv.G + k;
      plan.layout[n] = group_layout(fmt, drv, cfg.slice_width, k, plan.carry[l]);
      acc += drv.rr;
      int rate = drv.rq;
      if (acc >= drv.G) {
        rate = drv.rq + 1;
        acc -= drv.G;
      }
      plan.r[n] = rate;
      total += rate;
      plan.R[n] = total;
    }
  }
  // Z(n) runs over the rest of the slice with one column, over the rest of the line with more.
  const bool per_line = drv.m > 1;
  int after = 0;
  for (int n = drv.Ns - 1; n >= 0; --n) {
    if (per_line && n % drv.G == drv.G - 1) after = 0;
    plan.Z[n] = after;
    after += smax(fmt, plan.layout[n], drv.qp_max);
  }
  for (int n = 0; n < drv.Ns; ++n) {
    const int budget = per_line ? (n / drv.G + 1) * drv.B : drv.SB;
    plan.cap[n] = std::min(plan.R[n] + drv.J * drv.rq, budget - drv.X - plan.Z[n]);
  }
  return plan;
}

// HEADER
std::array<uint8_t, kHeaderBytes> make_header(const Config& cfg, const Derived& drv) {
  std::array<uint8_t, kHeaderBytes> h{};
  auto put16 = [&](int at, int value) {
    h[at] = static_cast<uint8_t>(value & 0xff);
    h[at + 1] = static_cast<uint8_t>((value >> 8) & 0xff);
  };
  for (int i = 0; i < 4; ++i) h[i] = kHeaderMagic[i];
  h[4] = kHeaderVersion;
  h[5] = static_cast<uint8_t>((cfg.chroma & 3) | (cfg.ycbcr ? 4 : 0) | (cfg.ich_en ? 8 : 0) |
                              (cfg.bp_en ? 16 : 0));
  h[6] = static_cast<uint8_t>(cfg.bpc);
  h[7] = static_cast<uint8_t>(drv.m);
  put16(8, cfg.pic_width);
  put16(10, cfg.pic_height);
  put16(12, cfg.slice_width);
  h[14] = static_cast<uint8_t>(cfg.slice_height);
  h[15] = static_cast<uint8_t>(cfg.bpp16);
  put16(16, drv.chunk_size);
  put16(18, drv.Drb);
  put16(20, drv.K);
  h[22] = static_cast<uint8_t>(drv.M);
  h[23] = static_cast<uint8_t>(cfg.flat_qp);
  h[24] = static_cast<uint8_t>(cfg.first_line_offset & 0xff);
  h[25] = static_cast<uint8_t>(cfg.flat_threshold);
  h[26] = static_cast<uint8_t>(drv.J);
  for (int i = 0; i < kQpTableEntries; ++i) h[28 + i] = static_cast<uint8_t>(cfg.qp_table[i]);
  for (int i = 0; i < kNumThresholds; ++i) h[44 + i] = static_cast<uint8_t>(cfg.thresh_frac[i]);
  return h;
}

bool parse_header(const uint8_t* data, size_t size, HeaderFields& fields, std::string& error) {
  if (size < static_cast<size_t>(kHeaderBytes)) {
    error = "stream shorter than a header";
    return false;
  }
  auto get16 = [&](int at) { return data[at] | (data[at + 1] << 8); };
  for (int i = 0; i < 4; ++i) {
    if (data[i] != kHeaderMagic[i]) {
      error = "bad magic";
      return false;
    }
  }
  if (data[4] != kHeaderVersion) {
    error = "bad version";
    return false;
  }
  Config& cfg = fields.cfg;
  cfg = Config{};
  cfg.chroma = data[5] & 3;
  cfg.ycbcr = (data[5] & 4) != 0;
  cfg.ich_en = (data[5] & 8) != 0;
  cfg.bp_en = (data[5] & 16) != 0;
  cfg.bpc = data[6];
  const int m = data[7];
  cfg.pic_width = get16(8);
  cfg.pic_height = get16(10);
  cfg.slice_width = get16(12);
  cfg.slice_height = data[14];
  cfg.bpp16 = data[15];
  fields.chunk_size = get16(16);
  fields.Drb = get16(18);
  fields.K = get16(20);
  fields.M = data[22];
  cfg.flat_qp = data[23];
  cfg.first_line_offset = static_cast<int8_t>(data[24]);
  cfg.flat_threshold = data[25];
  fields.J = data[26];
  for (int i = 0; i < kQpTableEntries; ++i) cfg.qp_table[i] = data[28 + i];
  for (int i = 0; i < kNumThresholds; ++i) cfg.thresh_frac[i] = data[44 + i];
  cfg.gap = 0;
  if (cfg.slice_width == 0 || m * cfg.slice_width != cfg.pic_width) {
    error = "slice count disagrees with the picture width";
    return false;
  }
  return true;
}

// PICTURES
void Picture::resize(int w, int h) {
  width = w;
  height = h;
  sample.assign(static_cast<size_t>(w) * h * kNumComp, 0);
}

void CodedPicture::resize(int w, int h, int cw) {
  width = w;
  height = h;
  chroma_width = cw;
  plane[0].assign(static_cast<size_t>(w) * h, 0);
  plane[1].assign(static_cast<size_t>(cw) * h, 0);
  plane[2].assign(static_cast<size_t>(cw) * h, 0);
  carried.assign(static_cast<size_t>(h) * kNumComp, 0);
}

CodedPicture to_coded(const Config& cfg, const Picture& pic) {
  const Format fmt = make_format(cfg);
  const int mask = (1 << cfg.bpc) - 1;
  const bool sub = cfg.chroma != kChroma444;
  CodedPicture out;
  out.resize(pic.width, pic.height, sub ? pic.width / 2 : pic.width);
  for (int y = 0; y < pic.height; ++y) {
    const LineCarry carry = line_carry(cfg, y);
    out.carried[y * kNumComp + 0] = 1;
    out.carried[y * kNumComp + 1] = carry.cb;
    out.carried[y * kNumComp + 2] = carry.cr;
    for (int x = 0; x < pic.width; ++x) {
      Pixel in = {pic.at(x, y, 0) & mask, pic.at(x, y, 1) & mask, pic.at(x, y, 2) & mask};
      if (!sub) {
        const Pixel coded = fmt.rgb ? rgb_to_coded(in, cfg.bpc) : in;
        for (int c = 0; c < kNumComp; ++c) out.at(x, y, c) = coded[c];
        continue;
      }
      out.at(x, y, 0) = in[0];
      if (x % 2 != 0) continue;
      if (carry.cb) out.at(x / 2, y, 1) = in[1];
      if (carry.cr) out.at(x / 2, y, 2) = in[2];
    }
  }
  return out;
}

Picture to_output(const Config& cfg, const CodedPicture& coded) {
  const Format fmt = make_format(cfg);
  const bool sub = cfg.chroma != kChroma444;
  Picture out;
  out.resize(coded.width, coded.height);
  for (int y = 0; y < coded.height; ++y) {
    for (int x = 0; x < coded.width; ++x) {
      if (!sub) {
        Pixel px = {coded.at(x, y, 0), coded.at(x, y, 1), coded.at(x, y, 2)};
        if (fmt.rgb) px = coded_to_rgb(px, cfg.bpc);
        for (int c = 0; c < kNumComp; ++c) out.at(x, y, c) = static_cast<uint16_t>(px[c]);
        continue;
      }
      out.at(x, y, 0) = static_cast<uint16_t>(coded.at(x, y, 0));
      if (x % 2 != 0) continue;
      for (int c = 1; c < kNumComp; ++c)
        if (coded.carried[y * kNumComp + c]) out.at(x, y, c) = static_cast<uint16_t>(coded.at(x / 2, y, c));
    }
  }
  return out;
}

Picture pad_from(const Config& cfg, const Picture& pic, int line, int x) {
  Picture out = pic;
  const uint16_t pad = static_cast<uint16_t>(1 << (cfg.bpc - 1));
  for (int y = line; y < pic.height; ++y)
    for (int px = (y == line ? x : 0); px < pic.width; ++px)
      for (int c = 0; c < kNumComp; ++c) out.at(px, y, c) = pad;
  return out;
}

}  // namespace udc
