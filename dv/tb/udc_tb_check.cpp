#include "udc_tb_check.h"

#include <algorithm>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <fstream>
#include <limits>
#include <sstream>

namespace udc_tb {

namespace {

struct OutFrame {
  std::vector<std::vector<OutBeat>> packets;
  std::vector<uint8_t> bytes;
  std::vector<long> byte_cycle;
};

std::string at_group(int row, int col, int line, int group) {
  std::ostringstream os;
  os << "slice row " << row << " column " << col << " line " << line << " group " << group;
  return os.str();
}

std::string frame_tag(const ExpectedFrame& e) {
  return "frame " + std::to_string(e.index) + " (" + e.image + "): ";
}

// Output beats cut into frames at tuser and into packets at tlast
std::vector<OutFrame> split_frames(const std::vector<OutBeat>& beats, RunReport& rep) {
  std::vector<OutFrame> frames;
  bool open_packet = false;
  for (const OutBeat& b : beats) {
    if (b.user) {
      if (open_packet) rep.fail("cycle " + std::to_string(b.cycle) + ": tuser inside an open packet");
      frames.emplace_back();
      open_packet = false;
    }
    if (frames.empty()) {
      rep.fail("cycle " + std::to_string(b.cycle) + ": output beat before the first header");
      continue;
    }
    OutFrame& f = frames.back();
    if (!open_packet) f.packets.emplace_back();
    f.packets.back().push_back(b);
    open_packet = !b.last;
    for (int i = 0; i < 8; ++i) {
      if (!((b.keep >> i) & 1)) continue;
      f.bytes.push_back(static_cast<uint8_t>((b.data >> (8 * i)) & 0xff));
      f.byte_cycle.push_back(b.cycle);
    }
  }
  return frames;
}

// Packet lengths, tkeep and tuser of one frame
void check_packets(const ExpectedFrame& e, const udc::Derived& drv, const OutFrame& out, RunReport& rep) {
  const size_t expect_packets = static_cast<size_t>(e.cfg.pic_height) + 1;
  if (out.packets.size() != expect_packets)
    rep.fail(frame_tag(e) + std::to_string(out.packets.size()) + " packets, expected " +
             std::to_string(expect_packets));
  int errors = 0;
  for (size_t p = 0; p < out.packets.size(); ++p) {
    const size_t expect = p == 0 ? udc::kHeaderBytes : static_cast<size_t>(drv.m) * drv.chunk_size;
    size_t got = 0;
    const auto& pk = out.packets[p];
    for (size_t i = 0; i < pk.size(); ++i) {
      const OutBeat& b = pk[i];
      got += static_cast<size_t>(__builtin_popcount(b.keep));
      const bool last = i + 1 == pk.size();
      const bool contiguous = (b.keep & (b.keep + 1)) == 0;
      if ((!last && b.keep != 0xff) || (last && !contiguous)) {
        if (errors++ == 0)
          rep.fail(frame_tag(e) + "packet " + std::to_string(p) + " beat " + std::to_string(i) + " has tkeep " +
                   hex(b.keep));
      }
      if (b.user != (p == 0 && i == 0) && errors++ == 0)
        rep.fail(frame_tag(e) + "tuser on packet " + std::to_string(p) + " beat " + std::to_string(i));
    }
    if (got != expect && errors++ == 0)
      rep.fail(frame_tag(e) + "packet " + std::to_string(p) + " holds " + std::to_string(got) + " bytes, expected " +
               std::to_string(expect) + " (line packet = m x chunk_size)");
  }
}

// Stream bit of the model encoder's slice mapped back to its group
std::string locate_bit(const udc::EncodeResult& enc, size_t slice, long bit) {
  const udc::SliceResult& s = enc.slices[slice];
  const long word = bit / udc::kMuxWordBits;
  if (word >= static_cast<long>(s.words.size())) return "slice fill after the last mux word";
  const udc::MuxWord& w = s.words[static_cast<size_t>(word)];
  const long ss_bit = static_cast<long>(w.index) * udc::kMuxWordBits + bit % udc::kMuxWordBits;
  long start = 0;
  for (const udc::GroupTrace& tr : s.groups) {
    const long len = tr.ss_len[static_cast<size_t>(w.ss)];
    if (ss_bit < start + len) {
      std::ostringstream os;
      os << "mux word " << word << " (substream " << w.ss << " word " << w.index << "), bit " << (ss_bit - start)
         << " of group n=" << tr.tag.n << " (line " << tr.tag.line << " group " << tr.tag.group << ", QP " << tr.qp
         << ", " << udc::mode_name(tr.mode) << ", substream length " << len << ")";
      return os.str();
    }
    start += len;
  }
  std::ostringstream os;
  os << "mux word " << word << " (substream " << w.ss << " word " << w.index << "), zero bits past the substream";
  return os.str();
}

// Where the time of a late group went: its due slot, the packet order and the packet before it
std::string late_detail(const ExpectedFrame& e, const udc::Derived& drv, const OutFrame& out,
                        const udc::SliceResult& s, const udc::GroupTrace& tr, long frame_byte,
                        const std::vector<const CodedRec*>& core_coded) {
  std::ostringstream os;
  const size_t packet_bytes = static_cast<size_t>(drv.m) * drv.chunk_size;
  const long packet = frame_byte < udc::kHeaderBytes ? 0 : 1 + (frame_byte - udc::kHeaderBytes) / static_cast<long>(packet_bytes);
  const long offset = frame_byte < udc::kHeaderBytes ? frame_byte : (frame_byte - udc::kHeaderBytes) % static_cast<long>(packet_bytes);
  os << "group n=" << tr.tag.n << " ends at stream bit " << tr.end_bit << " (C(n-1) + X = "
     << (tr.tag.n > 0 ? s.groups[static_cast<size_t>(tr.tag.n - 1)].C : 0) + drv.X << "), due at slot " << tr.due_slot
     << "; its last byte is byte " << offset << " of packet " << packet << " (line packet " << packet - 1 << ")";
  const size_t row_base = static_cast<size_t>(s.row) * drv.Ns;
  if (tr.due_slot < drv.Ns && row_base + static_cast<size_t>(tr.due_slot) < core_coded.size())
    os << "; group " << tr.due_slot << " of the column left the loop at cycle "
       << core_coded[row_base + static_cast<size_t>(tr.due_slot)]->cycle << ", so the byte is due from about cycle "
       << core_coded[row_base + static_cast<size_t>(tr.due_slot)]->cycle + 16;
  if (packet > 0 && static_cast<size_t>(packet) < out.packets.size()) {
    os << "; packet " << packet - 1 << " ended at cycle " << out.packets[static_cast<size_t>(packet - 1)].back().cycle
       << ", packet " << packet << " started at cycle " << out.packets[static_cast<size_t>(packet)].front().cycle;
  }
  (void)e;
  return os.str();
}

}  // namespace

std::string locate_byte(const udc::Config& cfg, const udc::Derived& drv, const udc::EncodeResult& enc, size_t byte,
                        uint8_t rtl, uint8_t model) {
  std::ostringstream os;
  char values[64];
  std::snprintf(values, sizeof values, "RTL 0x%02x, model 0x%02x", rtl, model);
  if (byte < static_cast<size_t>(udc::kHeaderBytes)) {
    os << "header byte " << byte << ": " << values;
    return os.str();
  }
  const size_t packet = static_cast<size_t>(drv.m) * drv.chunk_size;
  const size_t rel = byte - udc::kHeaderBytes;
  const int y = static_cast<int>(rel / packet);
  const int col = static_cast<int>((rel % packet) / drv.chunk_size);
  const int in_chunk = static_cast<int>(rel % drv.chunk_size);
  const int row = y / cfg.slice_height;
  const int line = y % cfg.slice_height;
  const long slice_byte = static_cast<long>(line) * drv.chunk_size + in_chunk;
  int first_bit = 0;
  while (first_bit < 7 && !(((rtl ^ model) >> (7 - first_bit)) & 1)) ++first_bit;
  os << "picture line " << y << " column " << col << " (slice row " << row << ", chunk " << line << ", byte "
     << in_chunk << " of the chunk, slice byte " << slice_byte << "): " << values << "; first bit "
     << first_bit << " is " << locate_bit(enc, static_cast<size_t>(row * drv.m + col), slice_byte * 8 + first_bit);
  return os.str();
}

// PSNR
bool ffmpeg_psnr(const CheckOptions& opt, const std::string& stem, const udc::Picture& a, const udc::Picture& b,
                 const udc::Config& cfg, double& psnr, std::string& error) {
  const std::string fa = opt.out_dir + "/" + stem + "_dec.raw";
  const std::string fb = opt.out_dir + "/" + stem + "_src.raw";
  const std::string stats = opt.out_dir + "/" + stem + "_psnr.txt";
  if (!write_planar(fa, a, cfg) || !write_planar(fb, b, cfg)) {
    error = "cannot write the PSNR frames";
    return false;
  }
  const std::string fmt = planar_format(cfg);
  const std::string size = std::to_string(a.width) + "x" + std::to_string(a.height);
  const std::string cmd = opt.ffmpeg + " -nostdin -v error -f rawvideo -pix_fmt " + fmt + " -s " + size + " -i " + fa +
                          " -f rawvideo -pix_fmt " + fmt + " -s " + size + " -i " + fb +
                          " -lavfi psnr=stats_file=" + stats + " -f null - 2>" + opt.out_dir + "/" + stem +
                          "_ffmpeg.log";
  std::remove(stats.c_str());
  if (std::system(cmd.c_str()) != 0) {
    error = "ffmpeg psnr failed: " + cmd;
    return false;
  }
  std::ifstream in(stats);
  std::string text;
  std::getline(in, text);
  const size_t at = text.find("psnr_avg:");
  if (at == std::string::npos) {
    error = "no psnr_avg in " + stats;
    return false;
  }
  const std::string value = text.substr(at + 9, text.find(' ', at) - at - 9);
  psnr = value == "inf" ? std::numeric_limits<double>::infinity() : std::stod(value);
  return true;
}

// ALL OUTPUT FRAMES
void check_output(const std::vector<ExpectedFrame>& expected, const std::vector<OutBeat>& beats,
                  const std::array<std::vector<RecGroup>, kCores>& rec,
                  const std::array<std::vector<CodedRec>, kCores>& coded, const CheckOptions& opt, RunReport& rep) {
  const std::vector<OutFrame> frames = split_frames(beats, rep);
  if (frames.size() != expected.size())
    rep.fail(std::to_string(frames.size()) + " output frames, expected " + std::to_string(expected.size()));

  std::array<size_t, kCores> rec_at{};
  std::array<size_t, kCores> coded_at{};
  int coded_notes = 0;
  for (size_t fi = 0; fi < expected.size(); ++fi) {
    const ExpectedFrame& e = expected[fi];
    const std::string tag = frame_tag(e);
    udc::Derived drv;
    udc::derive(e.cfg, drv, opt.impl);
    const int rows = e.cfg.pic_height / e.cfg.slice_height;
    const int L = e.cfg.slice_width;
    const udc::Format fmt = udc::make_format(e.cfg);

    // reconstruction of the cores, taken in order whether or not the output arrived
    std::vector<std::vector<const RecGroup*>> rtl_rec(static_cast<size_t>(drv.m));
    std::vector<std::vector<const CodedRec*>> rtl_coded(static_cast<size_t>(drv.m));
    const size_t per_core = static_cast<size_t>(rows) * drv.Ns;
    for (int c = 0; c < drv.m; ++c) {
      for (size_t i = 0; i < per_core && rec_at[c] < rec[c].size(); ++i) rtl_rec[c].push_back(&rec[c][rec_at[c]++]);
      for (size_t i = 0; i < per_core && coded_at[c] < coded[c].size(); ++i)
        rtl_coded[c].push_back(&coded[c][coded_at[c]++]);
      if (rtl_rec[c].size() != per_core)
        rep.fail(tag + "core " + std::to_string(c) + " wrote " + std::to_string(rtl_rec[c].size()) +
                 " reconstructed groups, expected " + std::to_string(per_core));
    }
    if (fi >= frames.size()) continue;
    const OutFrame& out = frames[fi];
    ++rep.frames_checked;

    // check 3: framing, header and slice size
    check_packets(e, drv, out, rep);
    const auto header = udc::make_header(e.cfg, drv);
    for (int i = 0; i < udc::kHeaderBytes && i < static_cast<int>(out.bytes.size()); ++i) {
      if (out.bytes[static_cast<size_t>(i)] != header[static_cast<size_t>(i)]) {
        char msg[96];
        std::snprintf(msg, sizeof msg, "header byte %d is 0x%02x, model 0x%02x", i, out.bytes[static_cast<size_t>(i)],
                      header[static_cast<size_t>(i)]);
        rep.fail(tag + msg);
        break;
      }
    }

    // model decoder on the bytes the RTL sent
    udc::DecodeOptions dopt;
    dopt.gap = e.cfg.gap;
    const udc::DecodeResult dec = udc::decode(out.bytes.data(), out.bytes.size(), dopt);
    const udc::Config& hc = dec.cfg;
    const bool same_set = hc.pic_width == e.cfg.pic_width && hc.pic_height == e.cfg.pic_height &&
                          hc.slice_width == e.cfg.slice_width && hc.slice_height == e.cfg.slice_height &&
                          hc.bpc == e.cfg.bpc && hc.chroma == e.cfg.chroma && hc.ycbcr == e.cfg.ycbcr &&
                          hc.bpp16 == e.cfg.bpp16;
    if (!dec.ok) {
      rep.fail(tag + "model decoder rejects the RTL stream: " + dec.error);
    } else if (!same_set) {
      std::ostringstream os;
      os << tag << "coded under another set: header " << hc.pic_width << "x" << hc.pic_height << " L "
         << hc.slice_width << " bpc " << hc.bpc << " bpp16 " << hc.bpp16 << ", expected " << e.cfg.pic_width << "x"
         << e.cfg.pic_height << " L " << e.cfg.slice_width << " bpc " << e.cfg.bpc << " bpp16 " << e.cfg.bpp16;
      rep.fail(os.str());
      continue;
    } else {
      if (dec.consumed != out.bytes.size())
        rep.fail(tag + "frame holds " + std::to_string(out.bytes.size()) + " bytes, the decoder consumed " +
                 std::to_string(dec.consumed));
      for (const udc::SliceResult& s : dec.slices) {
        if (s.fill_errors)
          rep.fail(tag + "slice row " + std::to_string(s.row) + " column " + std::to_string(s.col) + ": " +
                   std::to_string(s.fill_errors) + " non-zero padding, stuffing or fill bits");
        if (static_cast<long>(s.words.size()) * udc::kMuxWordBits > drv.SB)
          rep.fail(tag + "slice mux words exceed SB");
      }

      // First group of every slice: its QP and mode, and pixel 0 as the design and its source have it
      if (opt.measure_first_groups) {
        for (const udc::SliceResult& s : dec.slices) {
          if (s.groups.empty()) continue;
          const udc::GroupTrace& tr = s.groups.front();
          std::ostringstream os;
          os << tag << "first group of slice row " << s.row << " column " << s.col << ": QP " << tr.qp << ", mode "
             << udc::mode_name(tr.mode) << ", flat " << tr.flat << ", pixel 0 reconstructed";
          for (int c = 0; c < udc::kNumComp; ++c)
            if (tr.present[static_cast<size_t>(c)]) os << " " << tr.rec[static_cast<size_t>(c)][0];
          rep.note(os.str());
        }
      }

      // Occupancy after the first flat-to-busy change of every slice, as F(n) = C(n) - R(n - K)
      // against its headroom cap(n) - R(n - K), from the decoder's trace of the design's bits.
      if (opt.expect_fullness > 0) {
        for (const udc::SliceResult& s : dec.slices) {
          size_t change = 0;
          for (size_t n = 1; n < s.groups.size() && change == 0; ++n)
            if (s.groups[n - 1].flat && !s.groups[n].flat) change = n;
          if (change == 0) continue;
          const udc::GroupTrace& at = s.groups[change];
          size_t peak = change;
          double peak_ratio = -1;
          for (size_t n = change; n < s.groups.size(); ++n) {
            const udc::GroupTrace& tr = s.groups[n];
            const int room = tr.cap - tr.R_K;
            if (room <= 0) continue;
            const double ratio = static_cast<double>(tr.C - tr.R_K) / room;
            if (ratio > peak_ratio) {
              peak_ratio = ratio;
              peak = n;
            }
          }
          const udc::GroupTrace& top = s.groups[peak];
          std::ostringstream os;
          os << tag << "slice row " << s.row << " column " << s.col << ": busy after flat at line " << at.tag.line
             << " group " << at.tag.group << ", F " << at.C - at.R_K << " of " << at.cap - at.R_K
             << "; peak F " << top.C - top.R_K << " of " << top.cap - top.R_K << " ("
             << static_cast<int>(100.0 * peak_ratio) << "%) at line " << top.tag.line << " group " << top.tag.group
             << ", QP " << top.qp;
          rep.note(os.str());
          if (100.0 * peak_ratio < opt.expect_fullness)
            rep.fail(os.str() + ", below " + std::to_string(opt.expect_fullness) + "%");
        }
      }

      const udc::CodedPicture src = udc::to_coded(e.cfg, e.picture);
      long rec_bad = 0;
      long comp_bad = 0;
      long tag_bad = 0;
      long rc_bad = 0;
      long bound_bad = 0;
      for (const udc::SliceResult& s : dec.slices) {
        for (size_t n = 0; n < s.groups.size(); ++n) {
          const udc::GroupTrace& tr = s.groups[n];
          const int l = tr.tag.line;
          const int k = tr.tag.group;
          const std::string where = tag + at_group(s.row, s.col, l, k);
          ++rep.groups_checked;
          ++rep.modes[static_cast<size_t>(tr.mode)];

          // check 2: rate control state at every group
          if (tr.C > tr.cap || tr.C < tr.R_K) {
            if (rc_bad++ == 0)
              rep.fail(where + ": C(n) = " + std::to_string(tr.C) + " outside [R(n-K) = " + std::to_string(tr.R_K) +
                       ", cap(n) = " + std::to_string(tr.cap) + "]");
          }

          // check 1: reconstruction at the observation points
          const size_t idx = static_cast<size_t>(s.row) * drv.Ns + n;
          const auto& core_rec = rtl_rec[static_cast<size_t>(s.col)];
          if (idx < core_rec.size()) {
            const RecGroup& g = *core_rec[idx];
            const bool tag_ok = g.line == l && g.group == k && g.slice_first == (n == 0) &&
                                g.slice_last == (static_cast<int>(n) == drv.Ns - 1) && g.line_first == (k == 0) &&
                                g.line_last == (k == drv.G - 1) && g.first_line == (l == 0) &&
                                g.last_pix == tr.tag.last_pix && g.frame_first == (s.row == 0 && n == 0) &&
                                g.frame_last == (s.row == rows - 1 && static_cast<int>(n) == drv.Ns - 1);
            if (!tag_ok && tag_bad++ == 0) {
              std::ostringstream os;
              os << where << ": reconstruction tag line " << g.line << " group " << g.group << " last_pix "
                 << g.last_pix << " flags f" << g.frame_first << g.frame_last << " s" << g.slice_first << g.slice_last
                 << " l" << g.line_first << g.line_last << g.first_line << " at cycle " << g.cycle;
              rep.fail(os.str());
            }
            int present_mask = 0;
            for (int c = 0; c < udc::kNumComp; ++c)
              if (tr.present[static_cast<size_t>(c)]) present_mask |= 1 << c;
            if (g.comp != present_mask && comp_bad++ == 0) {
              std::ostringstream os;
              os << where << ": RTL writes back components " << hex(static_cast<uint32_t>(g.comp))
                 << ", the group codes " << hex(static_cast<uint32_t>(present_mask)) << " (cycle " << g.cycle << ")";
              rep.fail(os.str());
            }
            bool same = true;
            int bad_c = 0;
            int bad_j = 0;
            for (int j = 0; j < 3 && same; ++j)
              for (int c = 0; c < udc::kNumComp && same; ++c)
                if (tr.present[static_cast<size_t>(c)] &&
                    g.pix[static_cast<size_t>(j)][static_cast<size_t>(c)] !=
                        tr.rec[static_cast<size_t>(c)][static_cast<size_t>(j)]) {
                  same = false;
                  bad_c = c;
                  bad_j = j;
                }
            if (!same && rec_bad++ == 0) {
              std::ostringstream os;
              os << where << ": RTL reconstruction component " << bad_c << " pixel " << bad_j << " is "
                 << g.pix[static_cast<size_t>(bad_j)][static_cast<size_t>(bad_c)] << ", decoder of the RTL bits "
                 << tr.rec[static_cast<size_t>(bad_c)][static_cast<size_t>(bad_j)] << " (QP " << tr.qp << ", "
                 << udc::mode_name(tr.mode) << ", cycle " << g.cycle << ")";
              rep.fail(os.str());
            }
          }
          const auto& core_coded = rtl_coded[static_cast<size_t>(s.col)];
          if (idx < core_coded.size() && coded_notes < 3) {
            const CodedRec& r = *core_coded[idx];
            if (r.qp != tr.qp || r.mode != static_cast<int>(tr.mode) || r.flat != tr.flat || r.size != tr.size) {
              ++coded_notes;
              std::ostringstream os;
              os << where << ": coded record QP " << r.qp << " mode " << r.mode << " flat " << r.flat << " size "
                 << r.size << ", decoder QP " << tr.qp << " mode " << static_cast<int>(tr.mode) << " flat " << tr.flat
                 << " size " << tr.size;
              rep.note(os.str());
            }
          }

          // check 4: error bound in coded space, chroma units at chroma positions
          const int pic_line = s.row * e.cfg.slice_height + l;
          const udc::GroupLayout layout = udc::group_layout(fmt, drv, L, k, udc::line_carry(e.cfg, pic_line));
          for (int c = 0; c < udc::kNumComp; ++c) {
            if (!tr.present[static_cast<size_t>(c)]) continue;
            const udc::UnitPlace& unit = layout.unit[static_cast<size_t>(c)];
            const int eb = udc::error_bound(fmt, c, tr.qp);
            for (int j = 0; j < 3; ++j) {
              const int pos = std::min(unit.start + j, unit.line_len - 1);
              const int srcv = src.at(s.col * unit.line_len + pos, pic_line, c);
              const int recv = tr.rec[static_cast<size_t>(c)][static_cast<size_t>(j)];
              if (std::abs(recv - srcv) > eb && bound_bad++ == 0)
                rep.fail(where + ": component " + std::to_string(c) + " pixel " + std::to_string(j) + " rec " +
                         std::to_string(recv) + " source " + std::to_string(srcv) + " beyond eb " +
                         std::to_string(eb));
            }
          }
          if (!e.cfg.ycbcr && e.cfg.chroma == udc::kChroma444) {
            const std::array<int, 3> bound = udc::rgb_error_bound(fmt, tr.qp);
            for (int j = 0; j <= tr.tag.last_pix; ++j) {
              const int x = s.col * L + 3 * k + j;
              const int y = s.row * e.cfg.slice_height + l;
              for (int c = 0; c < 3; ++c) {
                const int diff = std::abs(static_cast<int>(dec.out.at(x, y, c)) - e.picture.at(x, y, c));
                if (diff > bound[static_cast<size_t>(c)] && bound_bad++ == 0)
                  rep.fail(where + ": RGB component " + std::to_string(c) + " off by " + std::to_string(diff) +
                           ", bound " + std::to_string(bound[static_cast<size_t>(c)]));
              }
            }
          }
        }
      }
      if (rec_bad > 1) rep.fail(tag + std::to_string(rec_bad) + " groups with a reconstruction mismatch");
      if (tag_bad > 1) rep.fail(tag + std::to_string(tag_bad) + " groups with a wrong reconstruction tag");
      if (comp_bad > 1) rep.fail(tag + std::to_string(comp_bad) + " groups with a wrong write-back component mask");

      // latency of every group against its deadline
      if (opt.measure_latency && e.latency > 0) {
        long late = 0;
        for (const udc::SliceResult& s : dec.slices) {
          for (const udc::GroupTrace& tr : s.groups) {
            const int y = s.row * e.cfg.slice_height + tr.tag.line;
            const int x = s.col * L + 3 * tr.tag.group;
            const long accepted = e.accept[static_cast<size_t>(y)][static_cast<size_t>(x / kBeatPix)];
            if (accepted < 0) continue;
            const long last_bit = std::max(0L, tr.end_bit - 1);
            const long slice_byte = last_bit / 8;
            const long chunk = slice_byte / drv.chunk_size;
            const long frame_byte = udc::kHeaderBytes +
                                    (static_cast<long>(s.row) * e.cfg.slice_height + chunk) * drv.m * drv.chunk_size +
                                    static_cast<long>(s.col) * drv.chunk_size + slice_byte % drv.chunk_size;
            if (frame_byte >= static_cast<long>(out.byte_cycle.size())) continue;
            const long departure = out.byte_cycle[static_cast<size_t>(frame_byte)];
            const long slack = accepted + e.latency - departure;
            ++rep.latency_groups;
            rep.min_slack = std::min(rep.min_slack, slack);
            rep.max_latency = std::max(rep.max_latency, departure - accepted);
            if (slack < 0) {
              ++rep.late_groups;
              if (late++ == 0 && opt.check_latency) {
                rep.fail(tag + at_group(s.row, s.col, tr.tag.line, tr.tag.group) + ": last bit left at cycle " +
                         std::to_string(departure) + ", first pixel accepted at " + std::to_string(accepted) +
                         ", D = " + std::to_string(e.latency) + " (late by " + std::to_string(-slack) + ")");
                rep.note(tag + late_detail(e, drv, out, s, tr, frame_byte, rtl_coded[static_cast<size_t>(s.col)]));
              }
            }
          }
        }
        if (late > 1 && opt.check_latency) rep.fail(tag + std::to_string(late) + " groups late");
      }
      rep.latency_d.push_back(e.latency);

      // PSNR of the decoded RTL bits against the source
      if (opt.measure_psnr) {
        PsnrFigure fig;
        fig.image = e.image;
        fig.bpc = e.cfg.bpc;
        fig.bpp16 = e.cfg.bpp16;
        fig.format = std::string(e.cfg.chroma == udc::kChroma422   ? "4:2:2"
                                 : e.cfg.chroma == udc::kChroma420 ? "4:2:0"
                                                                   : "4:4:4") +
                     (e.cfg.ycbcr ? " YCbCr" : " RGB");
        fig.target = opt.psnr_target;
        std::string error;
        std::string stem = opt.tag + "_" + std::to_string(e.index) + "_" + e.image;
        std::replace(stem.begin(), stem.end(), '/', '_');
        std::replace(stem.begin(), stem.end(), ' ', '_');
        bool ok = ffmpeg_psnr(opt, stem, dec.out, e.picture, e.cfg, fig.psnr, error);

        // BP on against BP off, the second from the model encoder and decoder
        fig.bp = e.cfg.bp_en && e.cfg.chroma == udc::kChroma444;
        fig.targets = opt.bp_targets;
        fig.run = opt.tag;
        if (ok && fig.bp) {
          // group n - 2 of a group from 13 on allows every vector up to 32
          const int full_from = (udc::kBpMaxVector + 3 * udc::kGroupPix - 1) / udc::kGroupPix;
          for (const udc::SliceResult& s : dec.slices) {
            for (const udc::GroupTrace& tr : s.groups) {
              const bool bp = tr.mode == udc::Mode::Bp;
              fig.bp_groups += bp;
              if (tr.tag.group < full_from) continue;
              ++fig.full_groups;
              fig.bp_full_groups += bp;
            }
          }
          const udc::EncodeResult enc_on = udc::encode(e.cfg, e.picture, opt.impl);
          for (const udc::SliceResult& s : enc_on.slices)
            for (const udc::GroupTrace& tr : s.groups) fig.bp_gated += tr.bp_gated;
          udc::Config off = e.cfg;
          off.bp_en = false;
          const udc::EncodeResult enc_off = udc::encode(off, e.picture, opt.impl);
          const udc::DecodeResult dec_off = udc::decode(enc_off.stream.data(), enc_off.stream.size(), dopt);
          if (!dec_off.ok) {
            error = "model decoder rejects the model's BP-off stream: " + dec_off.error;
            ok = false;
          } else {
            ok = ffmpeg_psnr(opt, stem + "_bp_off", dec_off.out, e.picture, e.cfg, fig.psnr_bp_off, error);
          }
        }
        if (!ok)
          rep.fail(tag + error);
        else
          rep.psnr.push_back(fig);
      }
    }

    // bytes against the model encoder, which the design matches exactly
    const udc::EncodeResult enc = udc::encode(e.cfg, e.picture, opt.impl);
    if (enc.stream == out.bytes) {
      ++rep.model_match;
    } else {
      ++rep.model_differ;
      std::string where;
      const size_t common = std::min(enc.stream.size(), out.bytes.size());
      size_t i = 0;
      while (i < common && enc.stream[i] == out.bytes[i]) ++i;
      if (i < common)
        where = locate_byte(e.cfg, drv, enc, i, out.bytes[i], enc.stream[i]);
      else
        where = "length " + std::to_string(out.bytes.size()) + ", model " + std::to_string(enc.stream.size());
      if (rep.model_first_diff.empty()) rep.model_first_diff = tag + where;
      rep.fail(tag + "differs from the model encoder at " + where);
    }
  }
}

// STATISTICS REGISTERS
void check_statistics(Env& env, const std::vector<ExpectedFrame>& expected, RunReport& rep) {
  const ExpectedFrame& e = expected.back();
  const udc::EncodeResult enc = udc::encode(e.cfg, e.picture);
  const uint32_t count = env.apb_read(kRegFrameCount).data;
  const uint32_t bytes = env.apb_read(kRegFrameBytes).data;
  const uint32_t bits = env.apb_read(kRegFrameBits).data;
  const uint32_t stuff = env.apb_read(kRegFrameStuff).data;
  if (count != expected.size())
    rep.fail("FRAME_COUNT " + std::to_string(count) + ", expected " + std::to_string(expected.size()));
  if (bytes != enc.stream.size())
    rep.fail("FRAME_BYTES " + std::to_string(bytes) + ", expected " + std::to_string(enc.stream.size()));
  if (bits != static_cast<uint32_t>(enc.frame_bits))
    rep.fail("FRAME_BITS " + std::to_string(bits) + ", model " + std::to_string(enc.frame_bits));
  if (stuff != static_cast<uint32_t>(enc.frame_stuff))
    rep.fail("FRAME_STUFF " + std::to_string(stuff) + ", model " + std::to_string(enc.frame_stuff));
  for (int q = 0; q < udc::kNumQp; ++q) {
    const uint32_t got = env.apb_read(kRegQpHist0 + 4u * q).data;
    if (got != static_cast<uint32_t>(enc.qp_hist[static_cast<size_t>(q)])) {
      rep.fail("QP_HIST" + std::to_string(q) + " " + std::to_string(got) + ", model " +
               std::to_string(enc.qp_hist[static_cast<size_t>(q)]));
      break;
    }
  }
}

}  // namespace udc_tb
