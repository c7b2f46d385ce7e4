#include <algorithm>
#include <sstream>
#include <stdexcept>

#include "udc_model_int.h"

namespace udc {

namespace {

struct DecodeError : std::runtime_error {
  using std::runtime_error::runtime_error;
};

// Funnels fed with mux words in request order
class Funnels {
 public:
  Funnels(const std::vector<uint8_t>& bytes, long slice_bits) : bytes_(bytes), slice_bits_(slice_bits) {}

  void take(const std::vector<int>& words, int step) {
    for (int k : words) {
      if (pos_ + kMuxWordBits > slice_bits_) throw DecodeError("mux words run past the slice size");
      stream.word_pos[k].push_back(pos_);
      stream.words.push_back({k, word_count_[k]++, step});
      for (int b = 0; b < kMuxWordBits; ++b) fill[k].put(stream_bit(pos_ + b), 1);
      pos_ += kMuxWordBits;
    }
  }

  int stream_bit(long b) const { return (bytes_[static_cast<size_t>(b / 8)] >> (7 - b % 8)) & 1; }
  long pos() const { return pos_; }

  std::array<BitBuffer, kNumSubstreams> fill;
  SliceStream stream;

 private:
  const std::vector<uint8_t>& bytes_;
  long slice_bits_;
  long pos_ = 0;
  std::array<int, kNumSubstreams> word_count_{};
};

int read_ones(BitReader& rd, int limit) {
  int ones = 0;
  while (rd.get_bit() == 1) {
    if (++ones > limit) throw DecodeError("prefix longer than the largest width");
  }
  return ones;
}

int read_luma_prefix(BitReader& rd, int limit, bool bp) {
  if (rd.get_bit() == 0) return 0;
  if (rd.get_bit() == 0) {
    if (bp) throw DecodeError("prefix 10 in a BP group");
    throw DecodeError("unexpected mode field");
  }
  return 1 + read_ones(rd, limit - 1);
}

void skip_zeros(BitReader& rd, int n, int& fill_errors) {
  for (int b = 0; b < n; ++b)
    if (rd.get_bit() != 0) ++fill_errors;
}

// ONE GROUP
GroupOut parse_group(const Format& fmt, const Derived& drv, GroupIn& in, int last_bp,
                     std::array<BitReader, kNumSubstreams>& rd, const std::array<size_t, kNumSubstreams>& start,
                     int& fill_errors) {
  GroupOut out;
  std::array<int, kNumComp> shift{};
  std::array<int, kNumComp> mw{};
  for (int c = 0; c < kNumComp; ++c) {
    shift[c] = quant_shift(fmt, c, in.qp);
    mw[c] = mid_width(fmt, c, in.qp);
  }
  const int pse0 = std::min(in.unit[0].ps, mw[0]);
  const int luma_limit = mw[0] - pse0;

  // mode field
  BitReader& s0 = rd[0];
  int luma_prefix = 0;
  if (s0.get_bit() == 0) {
    out.mode = Mode::Map;
  } else if (s0.get_bit() == 1) {
    out.mode = Mode::Map;
    luma_prefix = 1 + read_ones(s0, luma_limit - 1);
  } else if (s0.get_bit() == 0) {
    out.mode = Mode::Mid;
  } else if (s0.get_bit() == 0) {
    out.mode = Mode::Ich;
  } else {
    out.mode = Mode::Bp;
    out.bp.use = true;
    out.bp.repeat = s0.get_bit() == 1;
    auto read_vector = [&]() {
      if (out.bp.repeat) {
        if (last_bp == 0) throw DecodeError("BP repeat without an earlier BP group in the line");
        out.bp.vector = last_bp;
        return;
      }
      const int code = static_cast<int>(s0.get(kBpVectorBits));
      if (code >= kBpReservedCode) throw DecodeError("reserved BP vector");
      out.bp.vector = code + kBpMinVector;
    };
    if (drv.read.bp_vector_before_prefix) {
      read_vector();
      luma_prefix = read_luma_prefix(s0, mw[0], true);
    } else {
      luma_prefix = read_luma_prefix(s0, mw[0], true);
      read_vector();
    }
  }
  if (out.mode == Mode::Bp) {
    if (!drv.bp_on) throw DecodeError("BP group while BP is off");
    if (in.qp < kBpMinQp) throw DecodeError("BP group below the lowest BP QP");
    if (in.unit[0].pos < out.bp.vector) throw DecodeError("BP vector reaches before the line");
  }
  if (out.mode == Mode::Ich && !drv.ich_on) throw DecodeError("ICH group while ICH is off");
  in.bp = out.bp;

  // units
  out.ps = {in.unit[0].ps, in.unit[1].ps, in.unit[2].ps};
  for (int c = 0; c < kNumComp; ++c) {
    UnitIn& unit = in.unit[c];
    if (!unit.present) continue;
    BitReader& r = rd[unit.ss];
    const size_t unit_start = c == 0 ? start[0] : r.pos();
    switch (out.mode) {
      case Mode::Map:
      case Mode::Bp: {
        const int pse = out.mode == Mode::Bp ? 0 : std::min(unit.ps, mw[c]);
        const int prefix = c == 0 ? luma_prefix : read_ones(r, mw[c] - pse);
        const int w = pse + prefix;
        if (w > mw[c]) throw DecodeError("unit width above the midpoint width");
        int rsize = 0;
        for (int j = 0; j < kGroupPix; ++j) {
          const int q = sign_extend(r.get(w), w);
          const int pred = out.mode == Mode::Bp ? in.bp_left[kBpMaxVector - out.bp.vector + j][c]
                                                : predict_map(unit, j);
          out.q[c][j] = q;
          out.rec[c][j] = rec_p(pred, q, shift[c], fmt.cbd[c]);
          rsize = std::max(rsize, residual_size(q));
        }
        out.width[c] = w;
        out.prefix[c] = prefix;
        out.rsize[c] = rsize;
        out.ps[c] = rsize;
        break;
      }
      case Mode::Mid:
        for (int j = 0; j < kGroupPix; ++j) {
          out.q[c][j] = static_cast<int>(r.get(mw[c]));
          out.rec[c][j] = rec_mid(out.q[c][j], shift[c]);
        }
        out.width[c] = mw[c];
        out.ps[c] = mw[c];
        break;
      case Mode::Ich: {
        const int index = static_cast<int>(r.get(kIchIndexBits));
        Pixel colour{};
        if (!ich_lookup(in, index, colour)) throw DecodeError("ICH index selects no valid entry");
        out.ich_index[c] = index;
        for (int comp = 0; comp < kNumComp; ++comp) out.rec[comp][c] = colour[comp];
        break;
      }
    }
    const int used = static_cast<int>(r.pos() - unit_start);
    if (used < unit.len_min) skip_zeros(r, unit.len_min - used, fill_errors);
  }
  for (int k = 0; k < kNumSubstreams; ++k) {
    out.ss_len[k] = static_cast<int>(rd[k].pos() - start[k]);
    out.size += out.ss_len[k];
  }
  return out;
}

// ONE SLICE
SliceResult decode_slice(const Config& cfg, const Derived& drv, const std::vector<uint8_t>& bytes, int col, int row,
                         CodedPicture& coded) {
  const Format fmt = make_format(cfg);
  const SlicePlan plan = make_slice_plan(cfg, drv, row);
  SliceContext ctx(cfg, drv, plan);
  RateController rc(cfg, drv, plan);
  Funnels fun(bytes, drv.SB);
  MuxRequester mux(fmt.active_mask, drv.max_se);
  std::array<BitReader, kNumSubstreams> rd = {BitReader(fun.fill[0]), BitReader(fun.fill[1]),
                                              BitReader(fun.fill[2])};
  std::vector<std::array<int, kNumSubstreams>> group_len(drv.Ns);

  SliceResult res;
  res.col = col;
  res.row = row;
  res.groups.resize(drv.Ns);
  fun.take(mux.start(), -1);
  for (int l = 0; l < cfg.slice_height; ++l) {
    ctx.start_line();
    for (int k = 0; k < drv.G; ++k) {
      const int n = l * drv.G + k;
      try {
        GroupIn in = ctx.make_input(n);
        std::array<size_t, kNumSubstreams> start{};
        for (int s = 0; s < kNumSubstreams; ++s) start[s] = rd[s].pos();
        in.flat = rd[0].get_bit() == 1;
        RcDetail detail;
        in.qp = rc.request_qp(n, in.flat, &detail);
        GroupOut out = parse_group(fmt, drv, in, ctx.last_bp(), rd, start, res.fill_errors);
        const int stuff = rc.report_size(n, out.size);
        skip_zeros(rd[0], stuff, res.fill_errors);
        for (int s = 0; s < kNumSubstreams; ++s) {
          group_len[n][s] = static_cast<int>(rd[s].pos() - start[s]);
          if (rd[s].overrun()) throw DecodeError("group reads past its funnel");
        }
        fun.take(mux.after_group(group_len[n], n == drv.Ns - 1), n);
        ctx.finish_group(n, out);

        GroupTrace& tr = res.groups[n];
        tr.tag = ctx.make_tag(col, n);
        tr.qp = in.qp;
        tr.rc = detail;
        tr.flat = in.flat;
        tr.mode = out.mode;
        tr.bp = out.bp;
        for (int c = 0; c < kNumComp; ++c) {
          tr.present[c] = in.unit[c].present;
          tr.real[c] = in.unit[c].real;
        tr.rsize[c] = out.rsize[c];
        tr.q[c] = out.q[c];
          tr.width[c] = out.width[c];
          tr.prefix[c] = out.prefix[c];
          tr.rec[c] = out.rec[c];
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
      } catch (const DecodeError& err) {
        std::ostringstream os;
        os << "slice row " << row << " column " << col << " group " << n << ": " << err.what();
        throw DecodeError(os.str());
      }
    }
  }

  // leftover funnel bits and fill are zero
  for (int s = 0; s < kNumSubstreams; ++s)
    for (size_t b = rd[s].pos(); b < fun.fill[s].size(); ++b)
      if (fun.fill[s].bit(b)) ++res.fill_errors;
  for (long b = fun.pos(); b < drv.SB; ++b)
    if (fun.stream_bit(b)) ++res.fill_errors;

  fill_end_bits(drv, plan, fun.stream, group_len, res.groups);
  res.bytes = bytes;
  res.words = fun.stream.words;
  for (int s = 0; s < kNumSubstreams; ++s) res.ss_bits[s] = static_cast<long>(rd[s].pos());
  store_slice_rec(cfg, plan, ctx, col, coded);
  return res;
}

}  // namespace

// FRAME DECODER
DecodeResult decode(const uint8_t* data, size_t size, const DecodeOptions& opt) {
  DecodeResult res;
  HeaderFields hdr;
  if (!parse_header(data, size, hdr, res.error)) return res;
  res.cfg = hdr.cfg;
  Config& cfg = res.cfg;
  Derived& drv = res.drv;

  Status status;
  if (opt.gap >= 0) {
    cfg.gap = opt.gap;
    status = derive(cfg, drv, ImplSupports::all(), opt.read);
  } else {
    status = derive_with_drb(cfg, hdr.Drb, hdr.J, drv, opt.read);
  }
  if (status != Status::Ok) {
    res.error = std::string("header configuration fails validation: ") + status_name(status);
    return res;
  }
  // Drb + J is Drb0 whatever the gap, so the header fixes J as the encoder derived it.
  if (hdr.chunk_size != drv.chunk_size || hdr.Drb != drv.Drb || hdr.J != drv.J ||
      hdr.J != credit_for(drv, hdr.Drb + hdr.J) ||
      hdr.K != drv.K || hdr.M != drv.M) {
    res.error = "header derived values disagree with the derivation";
    return res;
  }

  const size_t packet = static_cast<size_t>(drv.m) * drv.chunk_size;
  const size_t total = kHeaderBytes + packet * cfg.pic_height;
  if (size < total) {
    res.error = "stream shorter than the frame";
    return res;
  }
  res.consumed = total;

  const bool sub = cfg.chroma != kChroma444;
  res.coded.resize(cfg.pic_width, cfg.pic_height, sub ? cfg.pic_width / 2 : cfg.pic_width);
  for (int y = 0; y < cfg.pic_height; ++y) {
    const LineCarry carry = line_carry(cfg, y);
    res.coded.carried[y * kNumComp + 0] = 1;
    res.coded.carried[y * kNumComp + 1] = carry.cb;
    res.coded.carried[y * kNumComp + 2] = carry.cr;
  }

  const int rows = cfg.pic_height / cfg.slice_height;
  try {
    for (int row = 0; row < rows; ++row) {
      for (int col = 0; col < drv.m; ++col) {
        std::vector<uint8_t> bytes;
        bytes.reserve(static_cast<size_t>(drv.SB) / 8);
        for (int chunk = 0; chunk < cfg.slice_height; ++chunk) {
          const size_t at = kHeaderBytes + packet * (row * cfg.slice_height + chunk) +
                            static_cast<size_t>(col) * drv.chunk_size;
          bytes.insert(bytes.end(), data + at, data + at + drv.chunk_size);
        }
        res.slices.push_back(decode_slice(cfg, drv, bytes, col, row, res.coded));
      }
    }
  } catch (const DecodeError& err) {
    res.error = err.what();
    return res;
  }
  res.out = to_output(cfg, res.coded);
  res.ok = true;
  return res;
}

}  // namespace udc
