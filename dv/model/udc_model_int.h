#pragma once

#include <array>
#include <cstdint>
#include <vector>

#include "udc_model.h"

namespace udc {

// BIT BUFFERS
class BitBuffer {
 public:
  void put(uint32_t value, int n);
  void put_ones(int n) { bits_.insert(bits_.end(), static_cast<size_t>(n), 1); }
  void put_zeros(int n) { bits_.insert(bits_.end(), static_cast<size_t>(n), 0); }
  size_t size() const { return bits_.size(); }
  int bit(size_t i) const { return i < bits_.size() ? bits_[i] : 0; }

 private:
  std::vector<uint8_t> bits_;
};

class BitReader {
 public:
  explicit BitReader(const BitBuffer& buf) : buf_(buf) {}
  uint32_t get(int n);
  int get_bit() { return static_cast<int>(get(1)); }
  size_t pos() const { return pos_; }
  bool overrun() const { return overrun_; }

 private:
  const BitBuffer& buf_;
  size_t pos_ = 0;
  bool overrun_ = false;
};

// CODING PRIMITIVES
int predict_map(const UnitIn& unit, int j);
int quantize(int e, int s);
int rec_p(int pred, int q, int s, int cbd);
int rec_mid(int q, int s);
int luma_prefix_bits(int p);
int sign_extend(uint32_t value, int w);

void emit_group(const Format& fmt, const GroupIn& in, const GroupOut& out, int stuff, const Readings& read,
                std::array<BitBuffer, kNumSubstreams>& ss);

// Slice stream from its substreams and per-group lengths
struct SliceStream {
  std::vector<MuxWord> words;
  std::vector<uint8_t> bytes;
  std::array<std::vector<long>, kNumSubstreams> word_pos;  // stream bit of each substream word
  bool overflow = false;
};

SliceStream build_slice_stream(const Derived& drv, unsigned active_mask,
                               const std::array<BitBuffer, kNumSubstreams>& ss,
                               const std::vector<std::array<int, kNumSubstreams>>& group_len);

void fill_end_bits(const Derived& drv, const SlicePlan& plan, const SliceStream& stream,
                   const std::vector<std::array<int, kNumSubstreams>>& group_len,
                   std::vector<GroupTrace>& traces);

// SLICE CONTEXT
// Reconstruction, neighbours, size prediction and history of one slice.
class SliceContext {
 public:
  SliceContext(const Config& cfg, const Derived& drv, const SlicePlan& plan);
  void start_line();
  GroupIn make_input(int n) const;
  void finish_group(int n, const GroupOut& out);
  GroupTag make_tag(int col, int n) const;
  int last_bp() const { return last_bp_; }
  const std::vector<int>& rec_line(int line, int c) const { return rec_[line][c]; }

 private:
  const Config& cfg_;
  const Derived& drv_;
  const SlicePlan& plan_;
  Format fmt_;
  std::vector<std::array<std::vector<int>, kNumComp>> rec_;
  std::array<int, kNumComp> ps_{};
  int last_bp_ = 0;
  History current_;
  std::array<History, kHistoryLag> ring_{};
};

void store_slice_rec(const Config& cfg, const SlicePlan& plan, const SliceContext& ctx, int col,
                     CodedPicture& coded);

}  // namespace udc
