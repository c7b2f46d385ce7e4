#include <cstdio>
#include <cstdlib>
#include <fstream>
#include <iostream>
#include <sstream>
#include <stdexcept>
#include <string>
#include <vector>

#include "udc_model.h"

namespace {

const char* const kHelp = R"(usage:
  udc_model derive --cfg K=V,...
  udc_model encode --cfg K=V,... in.raw out.bin [--trace trace.csv] [--rec rec.raw] [--coded coded.raw]
                   [--planar] [--check]
  udc_model decode in.bin out.raw [--trace trace.csv] [--coded coded.raw] [--planar] [--gap N]

Raw frames hold pic_width x pic_height pixels of three 16-bit little-endian
samples, component 0 R or Y, 1 G or Cb, 2 B or Cr. The default layout is
packed (c0 c1 c2 of pixel 0, then pixel 1, line by line); --planar stores the
three full-size planes one after the other. Bits above bpc are ignored on
input. In 4:2:2 the chroma of even pixels is used; in 4:2:0 even picture lines
use Cb (component 1) and odd lines Cr (component 2) of even pixels, and the
last line of an odd line count uses both. Decoded frames use the same layout
and leave chroma positions that carry no sample at 0. --coded writes the
coded-space reconstruction (YCoCg-R with offsets for RGB) in the same layout.
--trace writes one CSV row per group: QP with the rate controller's table
index, table, first-line and flatness QPs and guard projection, mode, sizes,
buffer state and reconstruction; an encoder trace adds the coded-space source.

Configuration keys (interface register fields, reset values by default):
  pic_width pic_height slice_width slice_height m (sets pic_width = m x slice_width)
  bpc chroma (444|422|420 or 0..3) ycbcr (0|1) bpp16 bpp (bits per pixel, e.g. 8.5)
  gap ich bp enable flat_qp first_line_offset flat_threshold
  qp_table (16 values separated by ':') thresh (15 values separated by ':')
  impl (formats and tools of a unit bench, a ':' list of 444 422 420 ich bp, or all; default all;
        code 11 is reserved and raised only for a set that leaves one of them out)
  read_bp_vector_first read_smin_actual read_sadmap_group_left (0|1)

Exit status: 0 ok, 1 usage or file error, 2 invalid configuration or stream,
3 failed run checks (encode --check).
)";

struct Options {
  udc::Config cfg;
  udc::ImplSupports impl;
  udc::Readings read;
  std::vector<std::string> files;
  std::string trace;
  std::string rec;
  std::string coded;
  bool planar = false;
  bool check = false;
  int gap = -1;
};

std::vector<int> parse_list(const std::string& text) {
  std::vector<int> values;
  std::stringstream ss(text);
  std::string item;
  while (std::getline(ss, item, ':')) values.push_back(std::stoi(item, nullptr, 0));
  return values;
}

void apply_cfg(const std::string& text, Options& opt) {
  std::stringstream ss(text);
  std::string item;
  int m = 0;
  bool width_set = false;
  while (std::getline(ss, item, ',')) {
    if (item.empty()) continue;
    const size_t eq = item.find('=');
    if (eq == std::string::npos) throw std::invalid_argument("configuration item without '=': " + item);
    const std::string key = item.substr(0, eq);
    const std::string val = item.substr(eq + 1);
    udc::Config& c = opt.cfg;
    auto num = [&]() { return std::stoi(val, nullptr, 0); };
    if (key == "pic_width") {
      c.pic_width = num();
      width_set = true;
    } else if (key == "pic_height") c.pic_height = num();
    else if (key == "slice_width") c.slice_width = num();
    else if (key == "slice_height") c.slice_height = num();
    else if (key == "m") m = num();
    else if (key == "bpc") c.bpc = num();
    else if (key == "chroma") {
      if (val == "444") c.chroma = udc::kChroma444;
      else if (val == "422") c.chroma = udc::kChroma422;
      else if (val == "420") c.chroma = udc::kChroma420;
      else c.chroma = num();
    } else if (key == "ycbcr") c.ycbcr = num() != 0;
    else if (key == "bpp16") c.bpp16 = num();
    else if (key == "bpp") c.bpp16 = static_cast<int>(std::stod(val) * 16 + 0.5);
    else if (key == "gap") c.gap = num();
    else if (key == "ich") c.ich_en = num() != 0;
    else if (key == "bp") c.bp_en = num() != 0;
    else if (key == "enable") c.enable = num() != 0;
    else if (key == "flat_qp") c.flat_qp = num();
    else if (key == "first_line_offset") c.first_line_offset = num();
    else if (key == "flat_threshold") c.flat_threshold = num();
    else if (key == "qp_table") {
      const auto v = parse_list(val);
      if (v.size() != c.qp_table.size()) throw std::invalid_argument("qp_table needs 16 values");
      for (size_t i = 0; i < v.size(); ++i) c.qp_table[i] = v[i];
    } else if (key == "thresh") {
      const auto v = parse_list(val);
      if (v.size() != c.thresh_frac.size()) throw std::invalid_argument("thresh needs 15 values");
      for (size_t i = 0; i < v.size(); ++i) c.thresh_frac[i] = v[i];
    } else if (key == "impl") {
      opt.impl = udc::ImplSupports{false, false, false, false, false};
      if (val == "all") {
        opt.impl = udc::ImplSupports::all();
      } else {
        std::stringstream ls(val);
        std::string tool;
        while (std::getline(ls, tool, ':')) {
          if (tool == "444") opt.impl.chroma444 = true;
          else if (tool == "422") opt.impl.chroma422 = true;
          else if (tool == "420") opt.impl.chroma420 = true;
          else if (tool == "ich") opt.impl.ich = true;
          else if (tool == "bp") opt.impl.bp = true;
          else throw std::invalid_argument("unknown impl item: " + tool);
        }
      }
    } else if (key == "read_bp_vector_first") opt.read.bp_vector_before_prefix = num() != 0;
    else if (key == "read_smin_actual") opt.read.s_min_actual_groups = num() != 0;
    else if (key == "read_sadmap_group_left") opt.read.sadmap_group_left = num() != 0;
    else throw std::invalid_argument("unknown configuration key: " + key);
  }
  if (m > 0 && !width_set) opt.cfg.pic_width = m * opt.cfg.slice_width;
  const int flo = opt.cfg.first_line_offset;
  if (flo < -16 || flo > 15) throw std::invalid_argument("first_line_offset outside -16 to 15");
}

Options parse_args(int argc, char** argv, int from) {
  Options opt;
  for (int i = from; i < argc; ++i) {
    const std::string arg = argv[i];
    auto next = [&]() -> std::string {
      if (i + 1 >= argc) throw std::invalid_argument(arg + " needs a value");
      return argv[++i];
    };
    if (arg == "--cfg") apply_cfg(next(), opt);
    else if (arg == "--trace") opt.trace = next();
    else if (arg == "--rec") opt.rec = next();
    else if (arg == "--coded") opt.coded = next();
    else if (arg == "--gap") opt.gap = std::stoi(next());
    else if (arg == "--planar") opt.planar = true;
    else if (arg == "--check") opt.check = true;
    else if (!arg.empty() && arg[0] == '-') throw std::invalid_argument("unknown option " + arg);
    else opt.files.push_back(arg);
  }
  return opt;
}

// RAW FILES
std::vector<uint8_t> read_file(const std::string& path) {
  std::ifstream in(path, std::ios::binary);
  if (!in) throw std::runtime_error("cannot read " + path);
  return std::vector<uint8_t>((std::istreambuf_iterator<char>(in)), std::istreambuf_iterator<char>());
}

void write_file(const std::string& path, const std::vector<uint8_t>& bytes) {
  std::ofstream out(path, std::ios::binary);
  out.write(reinterpret_cast<const char*>(bytes.data()), static_cast<std::streamsize>(bytes.size()));
  if (!out) throw std::runtime_error("cannot write " + path);
}

size_t sample_index(int w, int h, int x, int y, int c, bool planar) {
  if (planar) return (static_cast<size_t>(c) * h + y) * w + x;
  return (static_cast<size_t>(y) * w + x) * udc::kNumComp + c;
}

udc::Picture read_raw(const std::string& path, int w, int h, bool planar) {
  const std::vector<uint8_t> bytes = read_file(path);
  const size_t need = static_cast<size_t>(w) * h * udc::kNumComp * 2;
  if (bytes.size() != need) throw std::runtime_error(path + ": expected " + std::to_string(need) + " bytes");
  udc::Picture pic;
  pic.resize(w, h);
  for (int y = 0; y < h; ++y)
    for (int x = 0; x < w; ++x)
      for (int c = 0; c < udc::kNumComp; ++c) {
        const size_t at = 2 * sample_index(w, h, x, y, c, planar);
        pic.at(x, y, c) = static_cast<uint16_t>(bytes[at] | (bytes[at + 1] << 8));
      }
  return pic;
}

void write_raw(const std::string& path, const udc::Picture& pic, bool planar) {
  std::vector<uint8_t> bytes(static_cast<size_t>(pic.width) * pic.height * udc::kNumComp * 2);
  for (int y = 0; y < pic.height; ++y)
    for (int x = 0; x < pic.width; ++x)
      for (int c = 0; c < udc::kNumComp; ++c) {
        const size_t at = 2 * sample_index(pic.width, pic.height, x, y, c, planar);
        bytes[at] = static_cast<uint8_t>(pic.at(x, y, c) & 0xff);
        bytes[at + 1] = static_cast<uint8_t>(pic.at(x, y, c) >> 8);
      }
  write_file(path, bytes);
}

udc::Picture coded_as_picture(const udc::CodedPicture& coded) {
  udc::Picture pic;
  pic.resize(coded.width, coded.height);
  const bool sub = coded.chroma_width != coded.width;
  for (int y = 0; y < coded.height; ++y)
    for (int x = 0; x < coded.width; ++x) {
      pic.at(x, y, 0) = static_cast<uint16_t>(coded.at(x, y, 0));
      if (sub && x % 2 != 0) continue;
      for (int c = 1; c < udc::kNumComp; ++c)
        if (coded.carried[y * udc::kNumComp + c])
          pic.at(x, y, c) = static_cast<uint16_t>(coded.at(sub ? x / 2 : x, y, c));
    }
  return pic;
}

// COMMANDS
int run_derive(const Options& opt) {
  udc::Derived drv;
  const udc::Status status = udc::derive(opt.cfg, drv, opt.impl, opt.read);
  std::cout << udc::derived_text(opt.cfg, drv);
  return status == udc::Status::Ok ? 0 : 2;
}

int run_encode(const Options& opt) {
  if (opt.files.size() != 2) throw std::invalid_argument("encode needs in.raw and out.bin");
  const udc::Picture pic = read_raw(opt.files[0], opt.cfg.pic_width, opt.cfg.pic_height, opt.planar);
  const udc::EncodeResult enc = udc::encode(opt.cfg, pic, opt.impl, opt.read);
  if (enc.status != udc::Status::Ok) {
    std::cerr << "configuration rejected with status " << static_cast<int>(enc.status) << " ("
              << udc::status_name(enc.status) << ")\n";
    return 2;
  }
  write_file(opt.files[1], enc.stream);
  if (!opt.trace.empty()) udc::write_trace_csv(opt.trace, enc.slices, true);
  if (!opt.rec.empty()) write_raw(opt.rec, enc.out, opt.planar);
  if (!opt.coded.empty()) write_raw(opt.coded, coded_as_picture(enc.coded), opt.planar);
  std::cout << "bytes " << enc.stream.size() << " packets " << enc.packets.size() << " group_bits "
            << enc.frame_bits << " stuff " << enc.frame_stuff << "\n";
  if (opt.check) {
    const udc::CheckReport rep = udc::check_encode(opt.cfg, enc, pic);
    for (const std::string& msg : rep.messages) std::cerr << "check: " << msg << "\n";
    std::cout << "checks " << rep.checks << " failures " << rep.failures << "\n";
    if (rep.failures) return 3;
  }
  return 0;
}

int run_decode(const Options& opt) {
  if (opt.files.size() != 2) throw std::invalid_argument("decode needs in.bin and out.raw");
  const std::vector<uint8_t> bytes = read_file(opt.files[0]);
  udc::DecodeOptions dopt;
  dopt.read = opt.read;
  dopt.gap = opt.gap;
  const udc::DecodeResult dec = udc::decode(bytes.data(), bytes.size(), dopt);
  if (!dec.ok) {
    std::cerr << "decode failed: " << dec.error << "\n";
    return 2;
  }
  write_raw(opt.files[1], dec.out, opt.planar);
  if (!opt.trace.empty()) udc::write_trace_csv(opt.trace, dec.slices);
  if (!opt.coded.empty()) write_raw(opt.coded, coded_as_picture(dec.coded), opt.planar);
  int fill_errors = 0;
  for (const udc::SliceResult& s : dec.slices) fill_errors += s.fill_errors;
  std::cout << "frame " << dec.cfg.pic_width << "x" << dec.cfg.pic_height << " fill_errors " << fill_errors << "\n";
  return fill_errors ? 2 : 0;
}

}  // namespace

int main(int argc, char** argv) {
  if (argc < 2 || std::string(argv[1]) == "--help" || std::string(argv[1]) == "-h") {
    std::cout << kHelp;
    return argc < 2 ? 1 : 0;
  }
  const std::string cmd = argv[1];
  try {
    const Options opt = parse_args(argc, argv, 2);
    if (cmd == "derive") return run_derive(opt);
    if (cmd == "encode") return run_encode(opt);
    if (cmd == "decode") return run_decode(opt);
    std::cerr << "unknown command " << cmd << "\n" << kHelp;
    return 1;
  } catch (const std::exception& err) {
    std::cerr << "udc_model: " << err.what() << "\n";
    return 1;
  }
}
