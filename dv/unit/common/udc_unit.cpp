#include "udc_unit.h"

#include <algorithm>
#include <sstream>

namespace udc_unit {

// LAYOUTS
const Layout& cfg_layout() {
  static const Layout layout({
      {"enable", 1, 1},
      {"ich_en", 1, 1},
      {"bp_en", 1, 1},
      {"pic_width", 13, 1},
      {"pic_height", 16, 1},
      {"slice_width", 11, 1},
      {"slice_height", 7, 1},
      {"bpc", 4, 1},
      {"chroma", 2, 1},
      {"ycbcr", 1, 1},
      {"bpp16", 8, 1},
      {"gap", 16, 1},
      {"flat_qp", 5, 1},
      {"first_line_offset", 5, 1},
      {"flat_threshold", 8, 1},
      {"qp_table", 5, udc::kQpTableEntries},
      {"thresh_frac", 8, udc::kNumThresholds},
      {"slice_cols", 3, 1},
      {"groups", 9, 1},
      {"chunk_size", 11, 1},
      {"rate_q", 6, 1},
      {"rate_r", 9, 1},
      {"slice_groups", 15, 1},
      {"slice_bits", 20, 1},
      {"qp_max", 5, 1},
      {"active_substreams", 2, 1},
      {"max_se", 7, 1},
      {"mux_reserve", 9, 1},
      {"mux_delay", 5, 1},
      {"drain_delay", 10, 1},
      {"credit", 3, 1},
      {"removal_delay", 10, 1},
      {"buffer_size", 16, 1},
      {"thresh", 16, udc::kNumThresholds},
      {"deal_limit", 10, 1},
      {"latency", 12, 1},
      {"lag", 17, 1},
  });
  return layout;
}

const Layout& tag_layout() {
  static const Layout layout({
      {"set_id", 1, 1},
      {"frame_first", 1, 1},
      {"frame_last", 1, 1},
      {"slice_first", 1, 1},
      {"slice_last", 1, 1},
      {"line_first", 1, 1},
      {"line_last", 1, 1},
      {"first_line", 1, 1},
      {"chroma_lines", 2, 1},
      {"group", 9, 1},
      {"line", 6, 1},
      {"last_pix", 2, 1},
  });
  return layout;
}

const Layout& cgroup_layout() {
  static const Layout layout({
      {"tag", kTagBits, 1},
      {"mode", 2, 1},
      {"flat", 1, 1},
      {"qp", 5, 1},
      {"bp", 7, 1},
      {"ich_index", 5, 3},
      {"unit_present", 1, 3},
      {"width", 4, 3},
      {"prefix", 4, 3},
      {"value", kResidualBits, 9},  // [c][j] at index 3c + j
      {"size", 8, 1},
  });
  return layout;
}

const Layout& glen_layout() {
  static const Layout layout({
      {"tag", kTagBits, 1},
      {"len", 7, 3},
  });
  return layout;
}

void check_width(const char* type, int layout_bits, int rtl_bits) {
  if (layout_bits == rtl_bits) return;
  std::fprintf(stderr, "testbench layout of %s has %d bits, the RTL type %d\n", type, layout_bits, rtl_bits);
  std::exit(2);
}

// CONFIGURATION SETS
void pack_cfg(Bits& sets, int set, const udc::Config& cfg, const udc::Derived& drv) {
  const Layout& l = cfg_layout();
  const int base = set * l.total();
  auto put = [&](const char* name, long value, int index = 0) {
    sets.set(l, name, static_cast<uint64_t>(value), index, base);
  };
  put("enable", cfg.enable);
  put("ich_en", cfg.ich_en);
  put("bp_en", cfg.bp_en);
  put("pic_width", cfg.pic_width);
  put("pic_height", cfg.pic_height);
  put("slice_width", cfg.slice_width);
  put("slice_height", cfg.slice_height);
  put("bpc", cfg.bpc);
  put("chroma", cfg.chroma);
  put("ycbcr", cfg.ycbcr);
  put("bpp16", cfg.bpp16);
  put("gap", cfg.gap);
  put("flat_qp", cfg.flat_qp);
  put("first_line_offset", cfg.first_line_offset & 0x1f);
  put("flat_threshold", cfg.flat_threshold);
  for (int i = 0; i < udc::kQpTableEntries; ++i) put("qp_table", cfg.qp_table[i], i);
  for (int i = 0; i < udc::kNumThresholds; ++i) put("thresh_frac", cfg.thresh_frac[i], i);
  put("slice_cols", drv.m);
  put("groups", drv.G);
  put("chunk_size", drv.chunk_size);
  put("rate_q", drv.rq);
  put("rate_r", drv.rr);
  put("slice_groups", drv.Ns);
  put("slice_bits", drv.SB);
  put("qp_max", drv.qp_max);
  put("active_substreams", drv.A);
  put("max_se", drv.max_se);
  put("mux_reserve", drv.X);
  put("mux_delay", drv.M);
  put("drain_delay", drv.Drb);
  put("credit", drv.J);
  put("removal_delay", drv.K);
  put("buffer_size", drv.BS);
  for (int i = 0; i < udc::kNumThresholds; ++i) put("thresh", drv.T[i], i);
  put("deal_limit", drv.dlim);
  put("latency", drv.D);
  put("lag", drv.lag & 0x1ffff);
}

// TAGS
uint32_t pack_tag(const Tag& tag) {
  const Layout& l = tag_layout();
  Bits bits(l.total());
  bits.set(l, "set_id", tag.set_id);
  bits.set(l, "frame_first", tag.frame_first);
  bits.set(l, "frame_last", tag.frame_last);
  bits.set(l, "slice_first", tag.group.slice_first);
  bits.set(l, "slice_last", tag.group.slice_last);
  bits.set(l, "line_first", tag.group.line_first);
  bits.set(l, "line_last", tag.group.line_last);
  bits.set(l, "first_line", tag.group.first_line);
  bits.set(l, "chroma_lines", tag.group.chroma_lines);
  bits.set(l, "group", tag.group.group);
  bits.set(l, "line", tag.group.line);
  bits.set(l, "last_pix", tag.group.last_pix);
  return static_cast<uint32_t>(bits.get(0, l.total()));
}

Tag unpack_tag(uint64_t value) {
  const Layout& l = tag_layout();
  Bits bits(l.total());
  bits.set(0, l.total(), value);
  Tag tag;
  tag.set_id = static_cast<int>(bits.get(l, "set_id"));
  tag.frame_first = bits.get(l, "frame_first");
  tag.frame_last = bits.get(l, "frame_last");
  tag.group.slice_first = bits.get(l, "slice_first");
  tag.group.slice_last = bits.get(l, "slice_last");
  tag.group.line_first = bits.get(l, "line_first");
  tag.group.line_last = bits.get(l, "line_last");
  tag.group.first_line = bits.get(l, "first_line");
  tag.group.chroma_lines = static_cast<int>(bits.get(l, "chroma_lines"));
  tag.group.group = static_cast<int>(bits.get(l, "group"));
  tag.group.line = static_cast<int>(bits.get(l, "line"));
  tag.group.last_pix = static_cast<int>(bits.get(l, "last_pix"));
  return tag;
}

std::string tag_text(const Tag& tag) {
  std::ostringstream out;
  out << "set " << tag.set_id << " line " << tag.group.line << " group " << tag.group.group;
  return out.str();
}

std::vector<Tag> slice_tags(const udc::Derived& drv, const udc::SlicePlan& plan, int set_id, int slice_row,
                            int slice_rows) {
  std::vector<Tag> tags(drv.Ns);
  for (int n = 0; n < drv.Ns; ++n) {
    Tag& tag = tags[n];
    udc::GroupTag& g = tag.group;
    tag.set_id = set_id;
    g.row = slice_row;
    g.n = n;
    g.line = n / drv.G;
    g.group = n % drv.G;
    g.slice_first = n == 0;
    g.slice_last = n == drv.Ns - 1;
    g.line_first = g.group == 0;
    g.line_last = g.group == drv.G - 1;
    g.first_line = g.line == 0;
    g.chroma_lines = (plan.carry[g.line].cb ? 1 : 0) | (plan.carry[g.line].cr ? 2 : 0);
    g.last_pix = plan.layout[n].real_pix - 1;
    tag.frame_first = slice_row == 0 && n == 0;
    tag.frame_last = slice_row == slice_rows - 1 && n == drv.Ns - 1;
  }
  return tags;
}

// PICTURES
Content content_from_name(const std::string& name) {
  if (name == "natural") return Content::Natural;
  if (name == "noise") return Content::Noise;
  if (name == "flat") return Content::Flat;
  if (name == "edges") return Content::Edges;
  if (name == "extremes") return Content::Extremes;
  if (name == "periodic") return Content::Periodic;
  throw std::invalid_argument("unknown content " + name);
}

udc::Picture make_picture(const udc::Config& cfg, Content kind, std::mt19937_64& rng) {
  udc::Picture pic;
  pic.resize(cfg.pic_width, cfg.pic_height);
  const int top = (1 << cfg.bpc) - 1;
  std::uniform_int_distribution<int> any(0, top);
  std::uniform_int_distribution<int> coin(0, 99);
  // Natural content is made of patches, each a gradient, flat area, texture or edge.
  const int patch = 12;
  struct PatchKind {
    int type;
    udc::Pixel base;
    udc::Pixel slope_x;
    udc::Pixel slope_y;
    int noise;
  };
  const int px = (cfg.pic_width + patch - 1) / patch;
  const int py = (cfg.pic_height + patch - 1) / patch;
  std::vector<PatchKind> patches(static_cast<size_t>(px) * py);
  for (PatchKind& p : patches) {
    p.type = coin(rng) % 5;
    for (int c = 0; c < 3; ++c) {
      p.base[c] = any(rng);
      p.slope_x[c] = static_cast<int>(rng() % 9) - 4;
      p.slope_y[c] = static_cast<int>(rng() % 9) - 4;
    }
    p.noise = 1 << (rng() % (cfg.bpc - 2));
  }
  // Periodic content repeats one motif of 3 to 32 colours along every band of four lines.
  const int bands = (cfg.pic_height + 3) / 4;
  std::vector<std::vector<udc::Pixel>> motifs(kind == Content::Periodic ? static_cast<size_t>(bands) : 0);
  for (std::vector<udc::Pixel>& motif : motifs) {
    motif.resize(3 + rng() % 30);
    for (udc::Pixel& p : motif) p = {any(rng), any(rng), any(rng)};
  }
  for (int y = 0; y < cfg.pic_height; ++y) {
    for (int x = 0; x < cfg.pic_width; ++x) {
      udc::Pixel v{};
      for (int c = 0; c < 3; ++c) {
        int s = 0;
        switch (kind) {
          case Content::Noise: s = any(rng); break;
          case Content::Flat: s = (top / 3) + ((x / 40) % 2) * (1 << (cfg.bpc - 6)); break;
          case Content::Edges: s = ((x / 3 + y / 2 + c) % 3 == 0) ? top : (((x + y) % 5 == 0) ? 0 : top / 2); break;
          case Content::Extremes: s = (rng() % 2) ? top : 0; break;
          case Content::Periodic: {
            const std::vector<udc::Pixel>& motif = motifs[static_cast<size_t>(y / 4)];
            s = motif[static_cast<size_t>(x) % motif.size()][c];
            break;
          }
          case Content::Natural: {
            const PatchKind& p = patches[static_cast<size_t>(y / patch) * px + x / patch];
            const int lx = x % patch;
            const int ly = y % patch;
            switch (p.type) {
              case 0: s = p.base[c]; break;
              case 1: s = p.base[c] + p.slope_x[c] * lx * (1 << (cfg.bpc - 8)) + p.slope_y[c] * ly; break;
              case 2: s = p.base[c] + static_cast<int>(rng() % p.noise) - p.noise / 2; break;
              case 3: s = (lx + ly) % 4 < 2 ? p.base[c] : top - p.base[c]; break;
              default: s = any(rng); break;
            }
            break;
          }
        }
        v[c] = std::clamp(s, 0, top);
      }
      for (int c = 0; c < 3; ++c) pic.at(x, y, c) = static_cast<uint16_t>(v[c]);
    }
  }
  return pic;
}

// CONFIGURATIONS
udc::Config make_config(int slice_width, int bpc, int bpp16, bool ycbcr, int slice_height, int rows) {
  udc::Config cfg;
  cfg.slice_width = slice_width;
  cfg.pic_width = slice_width;
  cfg.slice_height = slice_height;
  cfg.pic_height = slice_height * rows;
  cfg.bpc = bpc;
  cfg.bpp16 = bpp16;
  cfg.ycbcr = ycbcr;
  return cfg;
}

udc::Config with_columns(udc::Config cfg, int columns) {
  cfg.pic_width = columns * cfg.slice_width;
  return cfg;
}

udc::Config with_chroma(udc::Config cfg, int chroma) {
  cfg.chroma = chroma;
  cfg.ycbcr = true;
  return cfg;
}

udc::Derived derive_or_die(const udc::Config& cfg, const char* what, const udc::ImplSupports& impl) {
  udc::Derived drv;
  const udc::Status status = udc::derive(cfg, drv, impl);
  if (status != udc::Status::Ok) {
    std::fprintf(stderr, "configuration %s is not valid: status %d (%s)\n", what, static_cast<int>(status),
                 udc::status_name(status));
    std::exit(2);
  }
  return drv;
}

// VERDICT
void Verdict::mismatch(uint64_t cycle, long index, const std::string& field, long long got, long long expected,
                       const char* item) {
  ++checks_;
  if (failures_++ == 0) {
    std::ostringstream out;
    out << "cycle " << cycle << ", " << item << " " << index << ", " << field << ": got " << got << ", expected "
        << expected;
    first_ = out.str();
  }
}

void Verdict::error(uint64_t cycle, const std::string& what) {
  if (failures_++ == 0) first_ = "cycle " + std::to_string(cycle) + ", " + what;
}

int Verdict::finish() {
  if (failures_ == 0) {
    std::printf("PASS %s (%ld checks%s%s)\n", name_.c_str(), checks_, note_.empty() ? "" : ", ", note_.c_str());
    return 0;
  }
  std::printf("FAIL %s: %s (%ld mismatches in %ld checks)\n", name_.c_str(), first_.c_str(), failures_, checks_);
  return 1;
}

// COMMAND LINE
void pack_group(Bits& bits, const Tag& tag, const std::array<udc::Pixel, udc::kGroupPix>& pixels) {
  bits.set(udc::kGroupPix * kPixelBits, kTagBits, pack_tag(tag));
  pack_pixels(bits, pixels);
}

int group_spacing(const udc::GroupTag& tag, int short_percent, int gap_percent, std::mt19937_64& rng) {
  int spacing = udc::kGroupPix;
  if (tag.line_last) {
    spacing = tag.last_pix + 1;
    if (static_cast<int>(rng() % 100) >= short_percent) spacing += static_cast<int>(rng() % 3);
  }
  if (static_cast<int>(rng() % 100) < gap_percent)
    spacing += (rng() % 8 == 0) ? 20 + static_cast<int>(rng() % 40) : 1 + static_cast<int>(rng() % 4);
  return spacing;
}

Args parse_args(int argc, char** argv) {
  Args args;
  for (int i = 1; i < argc; ++i) {
    const std::string a = argv[i];
    if (a == "--scenario" && i + 1 < argc) {
      args.scenario = argv[++i];
    } else if (a == "--seed" && i + 1 < argc) {
      args.seed = std::stoull(argv[++i]);
    } else if (a == "--max-cycles" && i + 1 < argc) {
      args.max_cycles = std::stoull(argv[++i]);
    } else if (a == "--list") {
      args.list = true;
    } else if (a == "--verbose") {
      args.verbose = true;
    } else if (a.rfind("+verilator", 0) == 0) {
      continue;
    } else {
      std::fprintf(stderr, "unknown argument %s\n", a.c_str());
      std::exit(2);
    }
  }
  return args;
}

std::unique_ptr<VerilatedContext> make_context(int argc, char** argv, uint64_t seed) {
  auto ctx = std::make_unique<VerilatedContext>();
  ctx->fatalOnError(false);
  ctx->randReset(2);
  ctx->randSeed(static_cast<int>(seed % 1000003 + 1));
  ctx->commandArgs(argc, argv);
  return ctx;
}

}  // namespace udc_unit
