#include <algorithm>
#include <stdexcept>

#include "udc_model_int.h"

namespace udc {

namespace {

// Padded source lines of one slice, coded space
std::vector<std::array<std::vector<int>, kNumComp>> slice_source(const Config& cfg, const Derived& drv,
                                                                 const SlicePlan& plan, const CodedPicture& src,
                                                                 int col) {
  const int L = cfg.slice_width;
  const bool sub = cfg.chroma != kChroma444;
  const int chroma_len = sub ? L / 2 : L;
  const int luma_pad = kGroupPix * drv.G;
  const int chroma_pad = sub ? kGroupPix * drv.Gc : luma_pad;
  std::vector<std::array<std::vector<int>, kNumComp>> lines(cfg.slice_height);
  for (int l = 0; l < cfg.slice_height; ++l) {
    const int y = plan.row * cfg.slice_height + l;
    const bool carries[kNumComp] = {true, plan.carry[l].cb, plan.carry[l].cr};
    for (int c = 0; c < kNumComp; ++c) {
      const int len = c == 0 ? L : chroma_len;
      const int pad = c == 0 ? luma_pad : chroma_pad;
      std::vector<int>& line = lines[l][c];
      line.assign(pad, 0);
      if (!carries[c]) continue;
      for (int pos = 0; pos < pad; ++pos) line[pos] = src.at(col * len + std::min(pos, len - 1), y, c);
    }
  }
  return lines;
}

BpIn make_bp_input(const Format& fmt, const std::vector<std::array<std::vector<int>, kNumComp>>& src,
                   const SliceContext& ctx, int L, int line, int k) {
  BpIn in;
  in.k = k;
  in.fmt = fmt;
  in.first_line = line == 0;
  in.last_vector = ctx.last_bp();
  const int i2 = kGroupPix * k - 2 * kGroupPix;
  for (int idx = 0; idx < kBpMaxVector + kGroupPix; ++idx) {
    const int pos = i2 - kBpMaxVector + idx;
    if (pos < 0) continue;
    for (int c = 0; c < kNumComp; ++c) in.src[idx][c] = src[line][c][pos];
  }
  if (line > 0) {
    for (int t = 0; t < kGroupPix + 1; ++t) {
      const int pos = std::clamp(i2 - 1 + t, 0, L - 1);
      for (int c = 0; c < kNumComp; ++c) in.above[t][c] = ctx.rec_line(line - 1, c)[pos];
    }
  }
  for (int c = 0; c < kNumComp; ++c) in.mid[c] = midpoint(fmt, c);
  return in;
}

// Words that are not complete M groups after their request step
int count_late_words(const Derived& drv, const std::vector<MuxWord>& words,
                     const std::vector<std::array<int, kNumSubstreams>>& group_len) {
  const int groups = static_cast<int>(group_len.size());
  std::vector<std::array<long, kNumSubstreams>> cum(groups);
  std::array<long, kNumSubstreams> total{};
  for (int n = 0; n < groups; ++n) {
    for (int k = 0; k < kNumSubstreams; ++k) total[k] += group_len[n][k];
    cum[n] = total;
  }
  int late = 0;
  for (const MuxWord& word : words) {
    const int ready = word.step + drv.M;
    if (ready >= groups - 1) continue;
    if (cum[ready][word.ss] < static_cast<long>(word.index + 1) * kMuxWordBits) ++late;
  }
  return late;
}

SliceResult encode_slice(const Config& cfg, const Derived& drv, const CodedPicture& src_pic, int col, int row,
                         CodedPicture& coded) {
  const Format fmt = make_format(cfg);
  const SlicePlan plan = make_slice_plan(cfg, drv, row);
  const auto src = slice_source(cfg, drv, plan, src_pic, col);
  SliceContext ctx(cfg, drv, plan);
  RateController rc(cfg, drv, plan);
  std::array<BitBuffer, kNumSubstreams> ss;
  std::vector<std::array<int, kNumSubstreams>> group_len(drv.Ns);

  SliceResult res;
  res.col = col;
  res.row = row;
  res.groups.resize(drv.Ns);
  for (int l = 0; l < cfg.slice_height; ++l) {
    ctx.start_line();
    BpState bp_state;
    for (int k = 0; k < drv.G; ++k) {
      const int n = l * drv.G + k;
      const GroupLayout& layout = plan.layout[n];
      GroupIn in = ctx.make_input(n);
      for (int c = 0; c < kNumComp; ++c) {
        if (!layout.unit[c].present) continue;
        for (int j = 0; j < kGroupPix; ++j) in.unit[c].src[j] = src[l][c][layout.unit[c].start + j];
      }
      in.flat = flatness(fmt, cfg.flat_threshold, in);
      RcDetail detail;
      in.qp = rc.request_qp(n, in.flat, &detail);
      bool bp_gated = false;
      if (drv.bp_on) {
        BpIn bp_in = make_bp_input(fmt, src, ctx, cfg.slice_width, l, k);
        if (k >= 2) bp_in.qp = res.groups[n - 2].qp;
        in.bp = bp_decide(bp_in, bp_state, drv.read);
        bp_gated = in.bp.use && in.qp < kBpMinQp;
        if (bp_gated) in.bp = BpChoice{};
      }

      const GroupOut out = code_group(fmt, in);
      const int stuff = rc.report_size(n, out.size);
      emit_group(fmt, in, out, stuff, drv.read, ss);
      group_len[n] = out.ss_len;
      group_len[n][0] += stuff;
      ctx.finish_group(n, out);

      GroupTrace& tr = res.groups[n];
      tr.tag = ctx.make_tag(col, n);
      tr.qp = in.qp;
      tr.rc = detail;
      tr.flat = in.flat;
      tr.mode = out.mode;
      tr.bp = out.bp;
      tr.bp_gated = bp_gated;
      for (int c = 0; c < kNumComp; ++c) {
        tr.present[c] = in.unit[c].present;
        tr.real[c] = in.unit[c].real;
        tr.rsize[c] = out.rsize[c];
        tr.q[c] = out.q[c];
        tr.width[c] = out.width[c];
        tr.prefix[c] = out.prefix[c];
        tr.rec[c] = out.rec[c];
        tr.src[c] = in.unit[c].src;
      }
      tr.ich_index = out.ich_index;
      tr.ss_len = group_len[n];
      tr.size = out.size;
      tr.stuff = stuff;
      tr.C = rc.C(n);
      tr.cap = rc.cap(n);
      tr.R = rc.R(n);
      tr.R_K = rc.R(n - drv.K);
      tr.F = rc.F(n);
    }
  }

  const SliceStream stream = build_slice_stream(drv, fmt.active_mask, ss, group_len);
  fill_end_bits(drv, plan, stream, group_len, res.groups);
  res.bytes = stream.bytes;
  res.words = stream.words;
  for (int k = 0; k < kNumSubstreams; ++k) res.ss_bits[k] = static_cast<long>(ss[k].size());
  res.late_words = count_late_words(drv, stream.words, group_len);
  store_slice_rec(cfg, plan, ctx, col, coded);
  return res;
}

}  // namespace

// FRAME ENCODER
EncodeResult encode(const Config& cfg, const Picture& pic, const ImplSupports& impl, const Readings& read) {
  EncodeResult res;
  res.status = derive(cfg, res.drv, impl, read);
  if (res.status != Status::Ok || !cfg.enable) return res;
  if (pic.width != cfg.pic_width || pic.height != cfg.pic_height)
    throw std::invalid_argument("picture size differs from the configuration");
  const Derived& drv = res.drv;

  res.src_coded = to_coded(cfg, pic);
  res.coded.resize(pic.width, pic.height, res.src_coded.chroma_width);
  res.coded.carried = res.src_coded.carried;
  const int rows = cfg.pic_height / cfg.slice_height;
  for (int row = 0; row < rows; ++row)
    for (int col = 0; col < drv.m; ++col)
      res.slices.push_back(encode_slice(cfg, drv, res.src_coded, col, row, res.coded));
  res.out = to_output(cfg, res.coded);

  // framing
  const auto header = make_header(cfg, drv);
  res.stream.assign(header.begin(), header.end());
  res.packets.push_back({0, header.size()});
  for (int y = 0; y < cfg.pic_height; ++y) {
    const int row = y / cfg.slice_height;
    const int chunk = y % cfg.slice_height;
    Packet pkt{res.stream.size(), static_cast<size_t>(drv.m) * drv.chunk_size};
    for (int col = 0; col < drv.m; ++col) {
      const auto& bytes = res.slices[row * drv.m + col].bytes;
      const auto from = bytes.begin() + static_cast<long>(chunk) * drv.chunk_size;
      res.stream.insert(res.stream.end(), from, from + drv.chunk_size);
    }
    res.packets.push_back(pkt);
  }

  // frame statistics
  for (const SliceResult& slice : res.slices) {
    for (const GroupTrace& tr : slice.groups) {
      ++res.qp_hist[tr.qp];
      res.frame_bits += tr.size;
      res.frame_stuff += tr.stuff;
    }
  }
  return res;
}

}  // namespace udc
