#include "udc_tb_frames.h"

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
  std::vector<uint8_t> raw(count * 2);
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
    throw std::runtime_error("corpus entry " + name + " has an unsupported pixel format " + e.pix_fmt);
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

std::string planar_format(int bpc, bool yuv) {
  std::string base = yuv ? "yuv444p" : "gbrp";
  if (bpc == 8) return base;
  return base + std::to_string(bpc) + "le";
}

bool write_planar(const std::string& path, const udc::Picture& pic, int bpc, bool yuv) {
  std::ofstream f(path, std::ios::binary);
  if (!f) return false;
  // gbrp keeps its planes in the order G, B, R
  const int order_rgb[3] = {1, 2, 0};
  const int order_yuv[3] = {0, 1, 2};
  const int* order = yuv ? order_yuv : order_rgb;
  std::vector<uint8_t> out;
  for (int p = 0; p < 3; ++p) {
    for (int y = 0; y < pic.height; ++y)
      for (int x = 0; x < pic.width; ++x) {
        const uint16_t v = pic.at(x, y, order[p]);
        out.push_back(static_cast<uint8_t>(v & 0xff));
        if (bpc > 8) out.push_back(static_cast<uint8_t>(v >> 8));
      }
  }
  f.write(reinterpret_cast<const char*>(out.data()), static_cast<std::streamsize>(out.size()));
  return static_cast<bool>(f);
}

}  // namespace udc_tb
