#pragma once

#include <map>
#include <string>
#include <vector>

#include "udc_model.h"

namespace udc_tb {

// A corpus frame as generated: 16-bit samples, component 0 R or Y
struct Image {
  std::string name;
  int width = 0;
  int height = 0;
  bool yuv = false;
  std::vector<uint16_t> sample;  // (y * width + x) * 3 + c
};

struct CorpusEntry {
  std::string name;
  int width = 0;
  int height = 0;
  std::string pix_fmt;
  std::string graph;
};

class Corpus {
 public:
  // corpus list and the folder of generated frames
  Corpus(const std::string& list_path, const std::string& frame_dir);
  const Image& image(const std::string& name);
  bool has(const std::string& name) const { return entries_.count(name) != 0; }
  std::vector<std::string> names() const;

 private:
  std::map<std::string, CorpusEntry> entries_;
  std::map<std::string, Image> cache_;
  std::string dir_;
};

// Picture of the given size at bpc bits, tiled from the image when it is smaller
udc::Picture make_picture(const Image& image, int width, int height, int bpc);

// Padded picture of a frame whose input ended at (line, x)
udc::Picture padded_picture(const udc::Config& cfg, const udc::Picture& pic, int line, int x);

// Planar raw file for ffmpeg in the format of the set (gbrp or yuv4xxp at bpc bits)
bool write_planar(const std::string& path, const udc::Picture& pic, const udc::Config& cfg);
std::string planar_format(const udc::Config& cfg);

// Size of a generated corpus frame, 0 for a pixel format the corpus does not use
size_t frame_bytes(const std::string& pix_fmt, int width, int height);

}  // namespace udc_tb
