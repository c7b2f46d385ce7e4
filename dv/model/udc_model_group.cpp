#include <algorithm>
#include <climits>
#include <cstdlib>

#include "udc_model_int.h"

namespace udc {

namespace {

constexpr uint32_t kCodeMid = 0x4;       // 100
constexpr int kCodeMidBits = 3;
constexpr uint32_t kCodeIch = 0xa;       // 1010
constexpr int kCodeIchBits = 4;
constexpr uint32_t kCodeBpNew = 0x16;    // 10110
constexpr uint32_t kCodeBpRepeat = 0x17; // 10111
constexpr int kCodeBpBits = 5;

int asr(int x, int s) { return x >= 0 ? (x >> s) : -((-x + (1 << s) - 1) >> s); }

bool within(const Pixel& colour, const std::array<int, kNumComp>& src, const std::array<int, kNumComp>& eb) {
  for (int c = 0; c < kNumComp; ++c)
    if (std::abs(colour[c] - src[c]) > eb[c]) return false;
  return true;
}

void put_luma_prefix(BitBuffer& buf, int p) {
  if (p == 0) {
    buf.put(0, 1);
    return;
  }
  buf.put(3, 2);
  buf.put_ones(p - 1);
  buf.put(0, 1);
}

}  // namespace

// PRIMITIVES
int predict_map(const UnitIn& unit, int j) {
  const int a = unit.left;
  if (!unit.has_above) return a;
  const int b = unit.above[kAboveOffset + j];
  const int cc = unit.above[kAboveOffset + j - 1];
  return std::clamp(a + b - cc, std::min(a, b), std::max(a, b));
}

int quantize(int e, int s) {
  const int h = s > 0 ? 1 << (s - 1) : 0;
  return asr(e + h, s);
}

int rec_p(int pred, int q, int s, int cbd) { return std::clamp(pred + q * (1 << s), 0, (1 << cbd) - 1); }

int rec_mid(int q, int s) { return (q << s) + (s > 0 ? 1 << (s - 1) : 0); }

int luma_prefix_bits(int p) { return p == 0 ? 1 : p + 2; }

int sign_extend(uint32_t value, int w) {
  if (w == 0) return 0;
  const int v = static_cast<int>(value);
  return (v & (1 << (w - 1))) ? v - (1 << w) : v;
}

void history_update(History& hist, const Pixel& colour) {
  int hit = -1;
  for (int e = 0; e < kHistoryEntries; ++e) {
    if (hist.valid[e] && hist.colour[e] == colour) {
      hit = e;
      break;
    }
  }
  const int last = hit >= 0 ? hit : kHistoryEntries - 1;
  for (int e = last; e > 0; --e) {
    hist.colour[e] = hist.colour[e - 1];
    hist.valid[e] = hist.valid[e - 1];
  }
  hist.colour[0] = colour;
  hist.valid[0] = true;
}

// FLATNESS
bool flatness(const Format& fmt, int flat_threshold, const GroupIn& in) {
  for (int c = 0; c < kNumComp; ++c) {
    const UnitIn& unit = in.unit[c];
    if (!unit.present) continue;
    int lo = INT_MAX;
    int hi = INT_MIN;
    for (int j = 0; j < unit.real; ++j) {
      lo = std::min(lo, unit.src[j]);
      hi = std::max(hi, unit.src[j]);
    }
    if (hi - lo > (flat_threshold << (fmt.cbd[c] - kFlatUnitBits))) return false;
  }
  return true;
}

// ICH
bool ich_lookup(const GroupIn& in, int index, Pixel& colour) {
  if (index < 0 || index >= kHistoryEntries) return false;
  if (in.first_line || index < kHistoryHistEntries) {
    if (in.history == nullptr || !in.history->valid[index]) return false;
    colour = in.history->colour[index];
    return true;
  }
  const int d = index - kHistoryHistEntries;
  for (int c = 0; c < kNumComp; ++c) colour[c] = in.unit[c].above[d];
  return true;
}

IchCandidate ich_search(const Format& fmt, const GroupIn& in) {
  IchCandidate cand;
  std::array<int, kNumComp> eb{};
  for (int c = 0; c < kNumComp; ++c) eb[c] = error_bound(fmt, c, in.qp);
  const int real = in.unit[0].real;
  cand.hit = true;
  for (int j = 0; j < real; ++j) {
    const std::array<int, kNumComp> src = {in.unit[0].src[j], in.unit[1].src[j], in.unit[2].src[j]};
    int found = -1;
    for (int index = 0; index < kHistoryEntries && found < 0; ++index) {
      Pixel colour{};
      if (ich_lookup(in, index, colour) && within(colour, src, eb)) {
        found = index;
        cand.colour[j] = colour;
      }
    }
    if (found < 0) {
      cand.hit = false;
      return cand;
    }
    cand.index[j] = found;
  }
  for (int j = real; j < kGroupPix; ++j) {
    cand.index[j] = cand.index[real - 1];
    cand.colour[j] = cand.colour[real - 1];
  }
  return cand;
}

// GROUP LOOP
GroupOut code_group(const Format& fmt, const GroupIn& in) {
  GroupOut out;
  const int qp = in.qp;
  std::array<int, kNumComp> shift{};
  std::array<int, kNumComp> mw{};
  for (int c = 0; c < kNumComp; ++c) {
    shift[c] = quant_shift(fmt, c, qp);
    mw[c] = mid_width(fmt, c, qp);
  }

  // P-MODE
  std::array<std::array<int, kGroupPix>, kNumComp> pred{};
  std::array<std::array<int, kGroupPix>, kNumComp> pq{};
  std::array<int, kNumSubstreams> len_p{};
  std::array<int, kNumSubstreams> len_mid{};
  bool allowed = true;
  for (int c = 0; c < kNumComp; ++c) {
    const UnitIn& unit = in.unit[c];
    if (!unit.present) continue;
    int rsize = 0;
    for (int j = 0; j < kGroupPix; ++j) {
      pred[c][j] = in.bp.use ? in.bp_left[kBpMaxVector - in.bp.vector + j][c] : predict_map(unit, j);
      pq[c][j] = quantize(unit.src[j] - pred[c][j], shift[c]);
      rsize = std::max(rsize, residual_size(pq[c][j]));
    }
    out.rsize[c] = rsize;
    if (rsize > mw[c]) allowed = false;
    const int pse = in.bp.use ? 0 : std::min(unit.ps, mw[c]);
    out.width[c] = std::max(rsize, pse);
    out.prefix[c] = out.width[c] - pse;

    int bits_p = kGroupPix * out.width[c];
    int bits_mid = kGroupPix * mw[c];
    if (c == 0) {
      const int bp_field = !in.bp.use ? 0 : (in.bp.repeat ? kCodeBpBits : kCodeBpBits + kBpVectorBits);
      bits_p += 1 + bp_field + luma_prefix_bits(out.prefix[0]);
      bits_mid += 1 + kCodeMidBits;
    } else {
      bits_p += out.prefix[c] + 1;
    }
    len_p[unit.ss] += std::max(unit.len_min, bits_p);
    len_mid[unit.ss] += std::max(unit.len_min, bits_mid);
  }
  for (int k = 0; k < kNumSubstreams; ++k) {
    out.size_p += len_p[k];
    out.size_mid += len_mid[k];
  }
  out.p_allowed = allowed;

  // MODE DECISION
  const bool use_p = allowed && out.size_p <= out.size_mid;
  out.mode = use_p ? (in.bp.use ? Mode::Bp : Mode::Map) : Mode::Mid;
  int cand_size = use_p ? out.size_p : out.size_mid;
  out.ss_len = use_p ? len_p : len_mid;

  IchCandidate ich;
  if (in.ich_on) {
    ich = ich_search(fmt, in);
    out.ich_hit = ich.hit;
    std::array<int, kNumSubstreams> len_ich{};
    len_ich[0] = std::max(in.unit[0].len_min, 1 + kCodeIchBits + kIchIndexBits);
    for (int c = 1; c < kNumComp; ++c) len_ich[c] = std::max(in.unit[c].len_min, kIchIndexBits);
    out.size_ich = len_ich[0] + len_ich[1] + len_ich[2];
    if (ich.hit && out.size_ich < cand_size) {
      out.mode = Mode::Ich;
      cand_size = out.size_ich;
      out.ss_len = len_ich;
    }
  }
  out.size = cand_size;
  if (out.mode == Mode::Bp) out.bp = in.bp;

  // RECONSTRUCTION
  out.ps = {in.unit[0].ps, in.unit[1].ps, in.unit[2].ps};
  for (int c = 0; c < kNumComp; ++c) {
    const UnitIn& unit = in.unit[c];
    if (!unit.present) continue;
    for (int j = 0; j < kGroupPix; ++j) {
      switch (out.mode) {
        case Mode::Map:
        case Mode::Bp:
          out.q[c][j] = pq[c][j];
          out.rec[c][j] = rec_p(pred[c][j], pq[c][j], shift[c], fmt.cbd[c]);
          break;
        case Mode::Mid:
          out.q[c][j] = unit.src[j] >> shift[c];
          out.rec[c][j] = rec_mid(out.q[c][j], shift[c]);
          break;
        case Mode::Ich:
          out.rec[c][j] = ich.colour[j][c];
          break;
      }
    }
    if (out.mode == Mode::Mid) {
      out.width[c] = mw[c];
      out.prefix[c] = 0;
      out.rsize[c] = 0;
      out.ps[c] = mw[c];
    } else if (out.mode == Mode::Ich) {
      out.width[c] = 0;
      out.prefix[c] = 0;
      out.rsize[c] = 0;
    } else {
      out.ps[c] = out.rsize[c];
    }
  }
  if (out.mode == Mode::Ich) out.ich_index = ich.index;
  return out;
}

// BLOCK PREDICTION DECISION
// A BP unit is coded against a predicted size of 0, so its prefix grows with its width.
int bp_estimate(const Format& fmt, int qp, const std::array<int, kNumComp>& largest, int mode_bits,
                bool block) {
  int bits = 0;
  for (int c = 0; c < kNumComp; ++c) {
    const int s = quant_shift(fmt, c, qp);
    const int h = s > 0 ? 1 << (s - 1) : 0;
    const int u = (largest[c] + h) >> s;
    int z = 0;
    if (u > 0) {
      z = 2;
      for (int t = u; t > 1; t >>= 1) ++z;
    }
    int unit = (c == 0 ? mode_bits : 1) + kGroupPix * z;
    if (block) unit += z + ((c == 0 && z > 0) ? 1 : 0);
    bits += std::max(kMinUnitBits, unit);
  }
  return bits;
}

BpChoice bp_decide(const BpIn& in, BpState& state, const Readings& read) {
  BpChoice choice;
  if (in.k < 2) return choice;
  const int i2 = kGroupPix * in.k - 2 * kGroupPix;
  const int here = kBpMaxVector;  // index of position i2

  int best_sad = INT_MAX;
  int best_v = 0;
  std::array<int, kNumComp> best_largest{};
  for (int v = kBpMinVector; v <= kBpMaxVector && i2 - v >= 0; ++v) {
    int sad = 0;
    std::array<int, kNumComp> largest{};
    for (int j = 0; j < kGroupPix; ++j) {
      for (int c = 0; c < kNumComp; ++c) {
        const int d = std::abs(in.src[here + j][c] - in.src[here + j - v][c]);
        sad += d;
        largest[c] = std::max(largest[c], d);
      }
    }
    if (sad < best_sad) {
      best_sad = sad;
      best_v = v;
      best_largest = largest;
    }
  }

  // group n - 2 at the line start has no vector and never wins
  const bool run = state.on && best_v != 0 && best_v == state.vector;
  if (best_v == 0) {
    state = BpState{};
    return choice;
  }

  std::array<int, kNumComp> map_largest{};
  for (int j = 0; j < kGroupPix; ++j) {
    const int left_pos = read.sadmap_group_left ? i2 - 1 : i2 + j - 1;
    for (int c = 0; c < kNumComp; ++c) {
      const int a = in.src[here + left_pos - i2][c];
      int pred = a;
      if (!in.first_line) {
        const int b = in.above[1 + j][c];
        const int cc = in.above[j][c];
        pred = std::clamp(a + b - cc, std::min(a, b), std::max(a, b));
      }
      map_largest[c] = std::max(map_largest[c], std::abs(in.src[here + j][c] - pred));
    }
  }

  // A new vector pays for its mode field, a running one for the repeat code less a margin.
  const int map_bits = bp_estimate(in.fmt, in.qp, map_largest, kBpMapModeBits, false);
  const bool won = run ? bp_estimate(in.fmt, in.qp, best_largest, kBpRunModeBits, true) <= map_bits + kBpRunMargin
                       : bp_estimate(in.fmt, in.qp, best_largest, kBpNewModeBits, true) <= map_bits;

  // BP is entered after two wins in a row with one vector and left at the first loss.
  const bool enter = won && state.won && best_v == state.vector;
  state.on = won && (state.on || enter);
  state.won = won;
  state.vector = won ? best_v : 0;
  if (!state.on) return choice;
  choice.use = true;
  choice.vector = best_v;
  choice.repeat = best_v == in.last_vector;
  return choice;
}

// GROUP BITS
void emit_group(const Format& fmt, const GroupIn& in, const GroupOut& out, int stuff, const Readings& read,
                std::array<BitBuffer, kNumSubstreams>& ss) {
  std::array<size_t, kNumSubstreams> start{};
  for (int k = 0; k < kNumSubstreams; ++k) start[k] = ss[k].size();
  std::array<int, kNumComp> mw{};
  for (int c = 0; c < kNumComp; ++c) mw[c] = mid_width(fmt, c, in.qp);

  // substream 0
  BitBuffer& s0 = ss[0];
  s0.put(in.flat ? 1 : 0, 1);
  switch (out.mode) {
    case Mode::Map: put_luma_prefix(s0, out.prefix[0]); break;
    case Mode::Mid: s0.put(kCodeMid, kCodeMidBits); break;
    case Mode::Ich: s0.put(kCodeIch, kCodeIchBits); break;
    case Mode::Bp:
      s0.put(out.bp.repeat ? kCodeBpRepeat : kCodeBpNew, kCodeBpBits);
      if (read.bp_vector_before_prefix) {
        if (!out.bp.repeat) s0.put(static_cast<uint32_t>(out.bp.vector - kBpMinVector), kBpVectorBits);
        put_luma_prefix(s0, out.prefix[0]);
      } else {
        put_luma_prefix(s0, out.prefix[0]);
        if (!out.bp.repeat) s0.put(static_cast<uint32_t>(out.bp.vector - kBpMinVector), kBpVectorBits);
      }
      break;
  }

  // unit payloads
  for (int c = 0; c < kNumComp; ++c) {
    const UnitIn& unit = in.unit[c];
    if (!unit.present) continue;
    BitBuffer& buf = ss[unit.ss];
    const size_t unit_start = buf.size();
    if (c > 0 && (out.mode == Mode::Map || out.mode == Mode::Bp)) {
      buf.put_ones(out.prefix[c]);
      buf.put(0, 1);
    }
    switch (out.mode) {
      case Mode::Map:
      case Mode::Bp:
        for (int j = 0; j < kGroupPix; ++j)
          buf.put(static_cast<uint32_t>(out.q[c][j]) & ((1u << out.width[c]) - 1), out.width[c]);
        break;
      case Mode::Mid:
        for (int j = 0; j < kGroupPix; ++j) buf.put(static_cast<uint32_t>(out.q[c][j]), mw[c]);
        break;
      case Mode::Ich: buf.put(static_cast<uint32_t>(out.ich_index[c]), kIchIndexBits); break;
    }
    const size_t from = c == 0 ? start[0] : unit_start;
    const size_t used = buf.size() - from;
    if (used < static_cast<size_t>(unit.len_min)) buf.put_zeros(unit.len_min - static_cast<int>(used));
  }
  s0.put_zeros(stuff);
}

GroupBits group_bits(const Format& fmt, const GroupIn& in, const GroupOut& out, int stuff, const Readings& read) {
  std::array<BitBuffer, kNumSubstreams> ss;
  emit_group(fmt, in, out, stuff, read, ss);
  GroupBits bits;
  for (int k = 0; k < kNumSubstreams; ++k)
    for (size_t b = 0; b < ss[k].size(); ++b) bits[k].push_back(static_cast<uint8_t>(ss[k].bit(b)));
  return bits;
}

}  // namespace udc
