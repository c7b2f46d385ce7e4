#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <sstream>

#include "udc_model.h"

namespace udc {

namespace {

constexpr size_t kMaxMessages = 20;

std::string where(const GroupTrace& tr) {
  std::ostringstream os;
  os << "slice (" << tr.tag.row << "," << tr.tag.col << ") line " << tr.tag.line << " group " << tr.tag.group << ": ";
  return os.str();
}

// Reconstruction of every group recomputed from the reconstructed picture
class PredictionCheck {
 public:
  PredictionCheck(const Config& cfg, const Derived& drv, const EncodeResult& enc, CheckReport& rep)
      : cfg_(cfg), drv_(drv), enc_(enc), rep_(rep), fmt_(make_format(cfg)) {}

  void run() {
    for (const SliceResult& slice : enc_.slices) {
      std::vector<std::vector<Pixel>> snapshots;
      std::vector<Pixel> hist;
      for (const GroupTrace& tr : slice.groups) {
        check_group(tr, snapshots);
        if (drv_.ich_on) {
          for (int j = 0; j <= tr.tag.last_pix; ++j) {
            const Pixel px = {tr.rec[0][j], tr.rec[1][j], tr.rec[2][j]};
            for (size_t e = 0; e < hist.size(); ++e) {
              if (hist[e] == px) {
                hist.erase(hist.begin() + static_cast<long>(e));
                break;
              }
            }
            hist.insert(hist.begin(), px);
            if (hist.size() > static_cast<size_t>(kHistoryEntries)) hist.pop_back();
          }
          snapshots.push_back(hist);
        }
      }
    }
  }

 private:
  void expect(bool ok, const GroupTrace& tr, const char* msg) {
    ++rep_.checks;
    if (!ok) rep_.fail(where(tr) + msg);
  }

  bool subsampled(int c) const { return c > 0 && cfg_.chroma != kChroma444; }
  int line_len(int c) const { return subsampled(c) ? cfg_.slice_width / 2 : cfg_.slice_width; }

  int sample(const GroupTrace& tr, int c, int pos, int y) const {
    return enc_.coded.at(tr.tag.col * line_len(c) + pos, y, c);
  }

  // Nearest earlier line of the slice carrying the component
  int line_above(const GroupTrace& tr, int c) const {
    const int top = tr.tag.row * cfg_.slice_height;
    for (int y = top + tr.tag.line - 1; y >= top; --y)
      if (enc_.coded.carried[y * kNumComp + c]) return y;
    return -1;
  }

  // First sample position of the unit, or -1 when the group codes none
  int unit_start(const GroupTrace& tr, int c) const {
    const int k = tr.tag.group;
    if (!subsampled(c)) return kGroupPix * k;
    const int y = tr.tag.row * cfg_.slice_height + tr.tag.line;
    if (!enc_.coded.carried[y * kNumComp + c]) return -1;
    if (c == 1) return k % 2 == 0 ? kGroupPix * (k / 2) : -1;
    if (k % 2 == 1) return kGroupPix * ((k - 1) / 2);
    return k == drv_.G - 1 ? kGroupPix * (drv_.Gc - 1) : -1;
  }

  void check_group(const GroupTrace& tr, const std::vector<std::vector<Pixel>>& snapshots) {
    const int y = tr.tag.row * cfg_.slice_height + tr.tag.line;
    for (int c = 0; c < kNumComp; ++c) {
      const int start = unit_start(tr, c);
      expect((start >= 0) == tr.present[c], tr, "unit placement");
      if (start < 0 || !tr.present[c]) continue;
      const int len = line_len(c);
      const int top = (1 << fmt_.cbd[c]) - 1;
      const int s = quant_shift(fmt_, c, tr.qp);
      const int half = s > 0 ? 1 << (s - 1) : 0;
      const int up = line_above(tr, c);
      int left = midpoint(fmt_, c);
      if (start > 0)
        left = sample(tr, c, start - 1, y);
      else if (up >= 0)
        left = sample(tr, c, 0, up);
      for (int j = 0; j < kGroupPix; ++j) {
        switch (tr.mode) {
          case Mode::Map:
          case Mode::Bp: {
            int pred = left;
            if (tr.mode == Mode::Bp) {
              expect(start - tr.bp.vector >= 0, tr, "BP vector before the line");
              expect(tr.qp >= kBpMinQp, tr, "BP group below the lowest BP QP");
              pred = sample(tr, c, std::max(0, start + j - tr.bp.vector), y);
            } else if (up >= 0) {
              const int b = sample(tr, c, std::clamp(start + j, 0, len - 1), up);
              const int cc = sample(tr, c, std::clamp(start + j - 1, 0, len - 1), up);
              pred = std::clamp(left + b - cc, std::min(left, b), std::max(left, b));
            }
            expect(residual_size(tr.q[c][j]) <= tr.width[c], tr, "residual wider than its unit");
            expect(tr.rec[c][j] == std::clamp(pred + tr.q[c][j] * (1 << s), 0, top), tr, "P-mode reconstruction");
            break;
          }
          case Mode::Mid:
            expect(tr.q[c][j] == tr.src[c][j] >> s && tr.rec[c][j] == (tr.q[c][j] << s) + half, tr,
                   "midpoint reconstruction");
            break;
          case Mode::Ich:
            break;
        }
      }
    }
    if (tr.mode == Mode::Ich) check_ich(tr, snapshots, y);
  }

  void check_ich(const GroupTrace& tr, const std::vector<std::vector<Pixel>>& snapshots, int y) {
    const int n = tr.tag.n;
    const std::vector<Pixel> none;
    const std::vector<Pixel>& hist = n >= kHistoryLag ? snapshots[n - kHistoryLag] : none;
    for (int j = 0; j < kGroupPix; ++j) {
      const int index = tr.ich_index[j];
      Pixel colour{};
      bool found = false;
      if (tr.tag.first_line || index < kHistoryHistEntries) {
        found = index < static_cast<int>(hist.size());
        if (found) colour = hist[index];
      } else {
        const int pos = std::clamp(kGroupPix * tr.tag.group - kAboveOffset + index - kHistoryHistEntries, 0,
                                   cfg_.slice_width - 1);
        for (int c = 0; c < kNumComp; ++c) colour[c] = sample(tr, c, pos, y - 1);
        found = true;
      }
      expect(found, tr, "ICH index selects no entry");
      for (int c = 0; c < kNumComp && found; ++c) expect(tr.rec[c][j] == colour[c], tr, "ICH reconstruction");
    }
  }

  const Config& cfg_;
  const Derived& drv_;
  const EncodeResult& enc_;
  CheckReport& rep_;
  Format fmt_;
};

// Rate controller recomputed from the traces
int trace_smax(const Format& fmt, const GroupTrace& tr, int qp) {
  const int chroma_min = fmt.chroma == kChroma444 ? kMinUnitBits : kMinSubUnitBits;
  int total = std::max(kMinUnitBits, 4 + kGroupPix * mid_width(fmt, 0, qp));
  for (int c = 1; c < kNumComp; ++c)
    if (tr.present[c]) total += std::max(chroma_min, kGroupPix * mid_width(fmt, c, qp));
  return total;
}

void check_rate_control(const Config& cfg, const Derived& drv, const EncodeResult& enc, CheckReport& rep) {
  const Format fmt = make_format(cfg);
  for (const SliceResult& slice : enc.slices) {
    const std::vector<GroupTrace>& g = slice.groups;
    const int ns = static_cast<int>(g.size());
    const bool per_line = drv.m > 1;
    std::vector<long> after(ns, 0);
    for (int n = ns - 2; n >= 0; --n) {
      const bool line_end = per_line && (n + 1) % drv.G == 0;
      after[n] = line_end ? 0L : after[n + 1] + trace_smax(fmt, g[n + 1], drv.qp_max);
    }
    auto C = [&](int n) { return n < 0 ? 0L : static_cast<long>(g[n].C); };
    auto R = [&](int n) { return n < 0 ? 0L : static_cast<long>(g[n].R); };
    for (int n = 0; n < ns; ++n) {
      const GroupTrace& tr = g[n];
      ++rep.checks;
      const long budget = per_line ? static_cast<long>(n / drv.G + 1) * drv.B : static_cast<long>(drv.SB);
      const long cap = std::min(R(n) + static_cast<long>(drv.J) * drv.rq, budget - drv.X - after[n]);
      if (cap != tr.cap) rep.fail(where(tr) + "cap(n) differs from its recomputation");

      const long fullness = n < kQpLag ? 0L : g[n - kQpLag].F;
      int idx = 0;
      for (int t : drv.T) idx += fullness >= t;
      int qp = std::min(cfg.qp_table[idx], drv.qp_max);
      if (tr.tag.line == 0) qp = std::clamp(qp + cfg.first_line_offset, 0, drv.qp_max);
      if (tr.flat) qp = std::min(qp, cfg.flat_qp);
      long y = C(n - kQpLag);
      for (int j = std::max(0, n - 2); j < n; ++j) y = std::max(y + trace_smax(fmt, g[j], g[j].qp), R(j - drv.K));
      while (qp < drv.qp_max && y + trace_smax(fmt, tr, qp) > cap) ++qp;
      ++rep.checks;
      if (qp != tr.qp) rep.fail(where(tr) + "QP differs from its recomputation");

      const long stuff = std::max(0L, R(n - drv.K) - C(n - 1) - tr.size);
      ++rep.checks;
      if (stuff != tr.stuff) rep.fail(where(tr) + "stuffing differs from its recomputation");
      ++rep.checks;
      if (tr.size > trace_smax(fmt, tr, tr.qp) || (tr.mode == Mode::Mid && tr.size != trace_smax(fmt, tr, tr.qp)))
        rep.fail(where(tr) + "group size against the midpoint size");
      ++rep.checks;
      if (tr.F != tr.C - R(n - drv.K)) rep.fail(where(tr) + "F(n)");
    }
  }
}

}  // namespace

void CheckReport::fail(const std::string& msg) {
  ++failures;
  if (messages.size() < kMaxMessages) messages.push_back(msg);
}

// RUN CHECKS OF ONE ENCODED FRAME
CheckReport check_encode(const Config& cfg, const EncodeResult& enc, const Picture& src) {
  CheckReport rep;
  auto expect = [&](bool ok, const std::string& msg) {
    ++rep.checks;
    if (!ok) rep.fail(msg);
  };
  expect(enc.status == Status::Ok, "configuration is not valid");
  if (enc.status != Status::Ok) return rep;
  const Derived& drv = enc.drv;
  const Format fmt = make_format(cfg);

  // framing
  const size_t packet = static_cast<size_t>(drv.m) * drv.chunk_size;
  expect(enc.stream.size() == kHeaderBytes + packet * cfg.pic_height, "frame byte count");
  expect(enc.packets.size() == static_cast<size_t>(cfg.pic_height) + 1, "packet count");
  for (size_t p = 0; p < enc.packets.size(); ++p)
    expect(enc.packets[p].length == (p == 0 ? static_cast<size_t>(kHeaderBytes) : packet), "packet length");

  // slices
  for (const SliceResult& slice : enc.slices) {
    expect(slice.bytes.size() * 8 == static_cast<size_t>(drv.SB), "slice size");
    const long used = static_cast<long>(slice.words.size()) * kMuxWordBits;
    expect(used <= drv.SB, "mux words exceed the slice size");
    bool zero_fill = true;
    for (long b = used; b < drv.SB; ++b)
      if ((slice.bytes[static_cast<size_t>(b / 8)] >> (7 - b % 8)) & 1) zero_fill = false;
    expect(zero_fill, "slice fill is not zero");
    expect(slice.late_words == 0, "mux word not complete within the mux delay");
    for (int k = 0; k < kNumSubstreams; ++k) {
      long words = 0;
      for (const MuxWord& w : slice.words) words += w.ss == k;
      const long unused = words * kMuxWordBits - slice.ss_bits[k];
      if (fmt.active_mask & (1u << k))
        expect(unused >= 0 && unused <= kMuxWordBits + drv.max_se - 1, "substream reserve exceeded");
      else
        expect(words == 0 && slice.ss_bits[k] == 0, "inactive substream carries bits");
    }

    int prev_c = 0;
    std::array<int, kNumComp> ps{};
    for (const GroupTrace& tr : slice.groups) {
      const std::string at = where(tr);
      const int n = tr.tag.n;
      expect(tr.qp >= 0 && tr.qp <= drv.qp_max, at + "QP out of range");
      expect(tr.C <= tr.cap, at + "C(n) above cap(n)");
      const size_t credited = static_cast<size_t>(std::min(n + drv.J, drv.Ns - 1));
      expect(tr.C <= slice.groups[credited].R, at + "C(n) above R(n + J)");
      expect(tr.C >= tr.R_K, at + "C(n) below R(n-K)");
      expect(tr.C == prev_c + tr.size + tr.stuff, at + "C(n) bookkeeping");
      for (int k = 0; k < kNumSubstreams; ++k) expect(tr.ss_len[k] <= drv.max_se, at + "substream bits above maxSe");
      expect(tr.end_bit >= 0 && tr.end_bit <= prev_c + drv.X, at + "group bits beyond C(n-1) + X");
      expect(tr.due_slot <= n + drv.Drb + drv.Xs + drv.J, at + "group due later than Xs + J slots after its rate");

      // per-group rate in closed form
      const long rate_end = static_cast<long>(tr.tag.line) * drv.B +
                            static_cast<long>(tr.tag.group + 1) * drv.B / drv.G;
      expect(tr.R == rate_end, at + "R(n) differs from its closed form");

      // size prediction
      if (tr.tag.line_first) ps = {0, 0, 0};
      for (int c = 0; c < kNumComp; ++c) {
        if (!tr.present[c]) continue;
        const int mw = mid_width(fmt, c, tr.qp);
        if (tr.mode == Mode::Map || tr.mode == Mode::Bp) {
          const int pse = tr.mode == Mode::Bp ? 0 : std::min(ps[c], mw);
          expect(tr.width[c] == std::max(tr.rsize[c], pse) && tr.prefix[c] == tr.width[c] - pse && tr.width[c] <= mw,
                 at + "unit width or prefix breaks the size prediction");
          ps[c] = tr.rsize[c];
        } else if (tr.mode == Mode::Mid) {
          ps[c] = mw;
        }
      }

      // error bound in coded space
      for (int c = 0; c < kNumComp; ++c) {
        if (!tr.present[c]) continue;
        const int eb = error_bound(fmt, c, tr.qp);
        for (int j = 0; j < kGroupPix; ++j)
          expect(std::abs(tr.rec[c][j] - tr.src[c][j]) <= eb, at + "sample outside eb(c)");
      }
      prev_c = tr.C;
    }
    expect(prev_c <= drv.SB - drv.X, "slice bits above SB - X");
  }

  PredictionCheck(cfg, drv, enc, rep).run();
  check_rate_control(cfg, drv, enc, rep);

  // output colour space
  if (cfg.chroma == kChroma444 && !cfg.ycbcr) {
    const int L = cfg.slice_width;
    const int mask = (1 << cfg.bpc) - 1;
    for (const SliceResult& slice : enc.slices) {
      for (const GroupTrace& tr : slice.groups) {
        const std::array<int, 3> bound = rgb_error_bound(fmt, tr.qp);
        const int y = tr.tag.row * cfg.slice_height + tr.tag.line;
        for (int j = 0; j <= tr.tag.last_pix; ++j) {
          const int x = tr.tag.col * L + kGroupPix * tr.tag.group + j;
          for (int c = 0; c < kNumComp; ++c)
            expect(std::abs(static_cast<int>(enc.out.at(x, y, c)) - (src.at(x, y, c) & mask)) <= bound[c],
                   where(tr) + "RGB sample outside its bound");
        }
      }
    }
  } else {
    for (int y = 0; y < cfg.pic_height; ++y)
      for (int x = 0; x < cfg.pic_width; ++x)
        expect(enc.out.at(x, y, 0) == enc.coded.at(x, y, 0), "output luma differs from the reconstruction");
  }
  return rep;
}

// DECODER AGAINST ENCODER
CheckReport compare_decode(const EncodeResult& enc, const DecodeResult& dec) {
  CheckReport rep;
  auto expect = [&](bool ok, const std::string& msg) {
    ++rep.checks;
    if (!ok) rep.fail(msg);
  };
  expect(dec.ok, "decoder failed: " + dec.error);
  if (!dec.ok) return rep;
  expect(dec.consumed == enc.stream.size(), "decoder consumed a different byte count");
  for (int c = 0; c < kNumComp; ++c) expect(dec.coded.plane[c] == enc.coded.plane[c], "coded reconstruction differs");
  expect(dec.out.sample == enc.out.sample, "output reconstruction differs");
  expect(dec.slices.size() == enc.slices.size(), "slice count");
  if (dec.slices.size() != enc.slices.size()) return rep;
  for (size_t s = 0; s < enc.slices.size(); ++s) {
    const SliceResult& a = enc.slices[s];
    const SliceResult& b = dec.slices[s];
    expect(b.fill_errors == 0, "non-zero padding, stuffing or fill bits");
    expect(a.words.size() == b.words.size(), "mux word count differs");
    for (size_t n = 0; n < a.groups.size(); ++n) {
      const GroupTrace& ga = a.groups[n];
      const GroupTrace& gb = b.groups[n];
      const bool same = ga.qp == gb.qp && ga.flat == gb.flat && ga.mode == gb.mode && ga.size == gb.size &&
                        ga.stuff == gb.stuff && ga.C == gb.C && ga.ss_len == gb.ss_len && ga.rec == gb.rec &&
                        ga.width == gb.width && ga.prefix == gb.prefix && ga.end_bit == gb.end_bit &&
                        ga.bp.vector == gb.bp.vector && ga.ich_index == gb.ich_index && ga.q == gb.q &&
                        ga.rsize == gb.rsize && ga.due_slot == gb.due_slot;
      expect(same, where(ga) + "decoder trace differs");
    }
  }
  return rep;
}

// TRACE FILE
void write_trace_csv(const std::string& path, const std::vector<SliceResult>& slices, bool with_source) {
  FILE* f = std::fopen(path.c_str(), "w");
  if (!f) return;
  std::fprintf(f,
               "col,row,line,group,n,qp,flat,mode,bp_vector,bp_repeat,present,width0,width1,width2,"
               "prefix0,prefix1,prefix2,ich0,ich1,ich2,len0,len1,len2,size,stuff,C,cap,R,R_K,F");
  for (int c = 0; c < kNumComp; ++c)
    for (int j = 0; j < kGroupPix; ++j) std::fprintf(f, ",rec%d_%d", c, j);
  for (int c = 0; c < kNumComp; ++c) std::fprintf(f, ",rsize%d", c);
  for (int c = 0; c < kNumComp; ++c)
    for (int j = 0; j < kGroupPix; ++j) std::fprintf(f, ",q%d_%d", c, j);
  std::fprintf(f, ",end_bit,due_slot,F_prev,idx,q_table,q_line,q_flat,guard_y");
  if (with_source)
    for (int c = 0; c < kNumComp; ++c)
      for (int j = 0; j < kGroupPix; ++j) std::fprintf(f, ",src%d_%d", c, j);
  std::fprintf(f, "\n");
  for (const SliceResult& slice : slices) {
    for (const GroupTrace& t : slice.groups) {
      std::fprintf(f, "%d,%d,%d,%d,%d,%d,%d,%s,%d,%d,%d%d%d", t.tag.col, t.tag.row, t.tag.line, t.tag.group,
                   t.tag.n, t.qp, t.flat ? 1 : 0, mode_name(t.mode), t.bp.vector, t.bp.repeat ? 1 : 0,
                   t.present[0] ? 1 : 0, t.present[1] ? 1 : 0, t.present[2] ? 1 : 0);
      for (int v : t.width) std::fprintf(f, ",%d", v);
      for (int v : t.prefix) std::fprintf(f, ",%d", v);
      for (int v : t.ich_index) std::fprintf(f, ",%d", v);
      for (int v : t.ss_len) std::fprintf(f, ",%d", v);
      std::fprintf(f, ",%d,%d,%d,%d,%d,%d,%d", t.size, t.stuff, t.C, t.cap, t.R, t.R_K, t.F);
      for (int c = 0; c < kNumComp; ++c)
        for (int j = 0; j < kGroupPix; ++j) std::fprintf(f, ",%d", t.rec[c][j]);
      for (int v : t.rsize) std::fprintf(f, ",%d", v);
      for (int c = 0; c < kNumComp; ++c)
        for (int j = 0; j < kGroupPix; ++j) std::fprintf(f, ",%d", t.q[c][j]);
      std::fprintf(f, ",%ld,%d,%d,%d,%d,%d,%d,%d", t.end_bit, t.due_slot, t.rc.F_prev, t.rc.idx, t.rc.q1, t.rc.q2,
                   t.rc.q3, t.rc.Y);
      if (with_source)
        for (int c = 0; c < kNumComp; ++c)
          for (int j = 0; j < kGroupPix; ++j) std::fprintf(f, ",%d", t.src[c][j]);
      std::fprintf(f, "\n");
    }
  }
  std::fclose(f);
}

}  // namespace udc
