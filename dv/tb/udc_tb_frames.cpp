#include "udc_tb_frames.h"

#include <algorithm>
#include <cstdio>
#include <fstream>
#include <sstream>
#include <stdexcept>

namespace udc_tb {

// CORPUS LIST
// Each line: name, size (WxH), pixel format, then the lavfi graph.
Corpus::Corpus(const std::string& list_path, const std::string& frame_dir) : dir_(frame_dir) {
  std::ifstream in(list_path);
  if (!in) throw std::runtime_error("cannot read the corpus list " + list_path);
  std::string line;
  while (std::getline(in, line)) {
    if (line.empty() || line[0] == '#') continue;
    std::istringstream ss(line);
    CorpusEntry e;
    std::string size;
    if (!(ss >> e.name >> size >> e.pix_fmt)) continue;
    std::getline(ss, e.graph);
    if (std::sscanf(size.c_str(), "%dx%d", &e.width, &e.height) != 2)
      throw std::runtime_error("corpus entry " + e.name + " has no size");
    entries_[e.name] = e;
  }
}

std::vector<std::string> Corpus::names() const {
  std::vector<std::string> out;
  for (const auto& kv : entries_) out.push_back(kv.first);
  return out;
}

const Image& Corpus::image(const std::string& name) {
  auto hit = cache_.find(name);
  if (hit != cache_.end()) return hit->second;
  auto it = entries_.find(name);
  if (it == entries_.end()) throw std::runtime_error("image " + name + " is not in the corpus");
  const CorpusEntry& e = it->second;
  Image img;
  img.name = name;
  img.width = e.width;
  img.height = e.height;
  const size_t count = static_cast<size_t>(e.width) * e.height * 3;
  img.sample.assign(count, 0);
  std::vector<uint8_t> raw(frame_bytes(e.pix_fmt, e.width, e.height));
  if (raw.empty()) throw std::runtime_error("corpus entry " + name + " has an unsupported pixel format " + e.pix_fmt);
  const std::string path = dir_ + "/" + name + ".raw";
  std::ifstream f(path, std::ios::binary);
  if (!f || !f.read(reinterpret_cast<char*>(raw.data()), static_cast<std::streamsize>(raw.size())))
    throw std::runtime_error("frame " + path + " is missing or short");
  auto word = [&](size_t i) { return static_cast<uint16_t>(raw[2 * i] | (raw[2 * i + 1] << 8)); };
  if (e.pix_fmt == "rgb48le") {
    for (size_t i = 0; i < count; ++i) img.sample[i] = word(i);
  } else if (e.pix_fmt == "yuv444p16le") {
    img.yuv = true;
    const size_t plane = static_cast<size_t>(e.width) * e.height;
    for (size_t p = 0; p < plane; ++p)
      for (int c = 0; c < 3; ++c) img.sample[p * 3 + c] = word(c * plane + p);
  } else {
    // Chroma planes are spread over the pixels they cover; the picture's
    // line and slot rules then pick the samples the block reads.
    img.yuv = true;
    const int shift_y = e.pix_fmt == "yuv420p16le" ? 1 : 0;
    const size_t plane = static_cast<size_t>(e.width) * e.height;
    const size_t chroma_width = static_cast<size_t>(e.width) / 2;
    const size_t chroma_plane = chroma_width * static_cast<size_t>((e.height + shift_y) >> shift_y);
    for (int y = 0; y < e.height; ++y)
      for (int x = 0; x < e.width; ++x) {
        const size_t p = static_cast<size_t>(y) * e.width + x;
        const size_t q = static_cast<size_t>(y >> shift_y) * chroma_width + x / 2;
        img.sample[p * 3] = word(p);
        img.sample[p * 3 + 1] = word(plane + q);
        img.sample[p * 3 + 2] = word(plane + chroma_plane + q);
      }
  }
  return cache_[name] = img;
}

// PICTURES
udc::Picture make_picture(const Image& image, int width, int height, int bpc) {
  udc::Picture pic;
  pic.resize(width, height);
  for (int y = 0; y < height; ++y)
    for (int x = 0; x < width; ++x)
      for (int c = 0; c < 3; ++c) {
        const size_t at = (static_cast<size_t>(y % image.height) * image.width + x % image.width) * 3 + c;
        pic.at(x, y, c) = static_cast<uint16_t>(image.sample[at] >> (16 - bpc));
      }
  return pic;
}

udc::Picture padded_picture(const udc::Config& cfg, const udc::Picture& pic, int line, int x) {
  if (line >= pic.height) return pic;
  return udc::pad_from(cfg, pic, line, x);
}

size_t frame_bytes(const std::string& pix_fmt, int width, int height) {
  const size_t luma = static_cast<size_t>(width) * height * 2;
  if (pix_fmt == "rgb48le" || pix_fmt == "yuv444p16le") return 3 * luma;
  if (pix_fmt == "yuv422p16le") return 2 * luma;
  if (pix_fmt == "yuv420p16le") return luma + 2 * static_cast<size_t>(width / 2) * ((height + 1) / 2) * 2;
  return 0;
}

std::string planar_format(const udc::Config& cfg) {
  std::string base = !cfg.ycbcr                        ? "gbrp"
                     : cfg.chroma == udc::kChroma422 ? "yuv422p"
                     : cfg.chroma == udc::kChroma420 ? "yuv420p"
                                                     : "yuv444p";
  if (cfg.bpc == 8) return base;
  return base + std::to_string(cfg.bpc) + "le";
}

// 4:2:0 chroma row r comes from picture line 2r (Cb) and 2r + 1 (Cr), and
// from line 2r for both when that is the last line of an odd count.
bool write_planar(const std::string& path, const udc::Picture& pic, const udc::Config& cfg) {
  std::ofstream f(path, std::ios::binary);
  if (!f) return false;
  std::vector<uint8_t> out;
  auto put = [&](uint16_t v) {
    out.push_back(static_cast<uint8_t>(v & 0xff));
    if (cfg.bpc > 8) out.push_back(static_cast<uint8_t>(v >> 8));
  };
  if (!cfg.ycbcr || cfg.chroma == udc::kChroma444) {
    // gbrp keeps its planes in the order G, B, R
    const int order_rgb[3] = {1, 2, 0};
    const int order_yuv[3] = {0, 1, 2};
    const int* order = cfg.ycbcr ? order_yuv : order_rgb;
    for (int p = 0; p < 3; ++p)
      for (int y = 0; y < pic.height; ++y)
        for (int x = 0; x < pic.width; ++x) put(pic.at(x, y, order[p]));
  } else {
    for (int y = 0; y < pic.height; ++y)
      for (int x = 0; x < pic.width; ++x) put(pic.at(x, y, 0));
    const bool half_height = cfg.chroma == udc::kChroma420;
    const int rows = half_height ? (pic.height + 1) / 2 : pic.height;
    for (int c = 1; c < 3; ++c)
      for (int r = 0; r < rows; ++r) {
        const int y = half_height ? std::min(2 * r + c - 1, pic.height - 1) : r;
        for (int x = 0; x < pic.width; x += 2) put(pic.at(x, y, c));
      }
  }
  f.write(reinterpret_cast<const char*>(out.data()), static_cast<std::streamsize>(out.size()));
  return static_cast<bool>(f);
}

}  // namespace udc_tb
