#include <algorithm>

#include "udc_model_int.h"

namespace udc {

// BIT BUFFERS
void BitBuffer::put(uint32_t value, int n) {
  for (int b = n - 1; b >= 0; --b) bits_.push_back(static_cast<uint8_t>((value >> b) & 1u));
}

uint32_t BitReader::get(int n) {
  uint32_t value = 0;
  for (int b = 0; b < n; ++b) {
    if (pos_ >= buf_.size()) overrun_ = true;
    value = (value << 1) | static_cast<uint32_t>(buf_.bit(pos_));
    ++pos_;
  }
  return value;
}

// MUX REQUEST RULE
MuxRequester::MuxRequester(unsigned active_mask, int max_se) : active_(active_mask), max_se_(max_se) {}

std::vector<int> MuxRequester::top_up() {
  std::vector<int> words;
  for (int k = 0; k < kNumSubstreams; ++k) {
    if (!(active_ & (1u << k))) continue;
    while (fill_[k] < max_se_) {
      words.push_back(k);
      fill_[k] += kMuxWordBits;
    }
  }
  return words;
}

std::vector<int> MuxRequester::start() { return top_up(); }

std::vector<int> MuxRequester::after_group(const std::array<int, kNumSubstreams>& len, bool last_group) {
  for (int k = 0; k < kNumSubstreams; ++k) {
    fill_[k] -= len[k];
    if (fill_[k] < 0) underflow_ = true;
  }
  if (last_group) return {};
  return top_up();
}

std::vector<MuxWord> mux_order(unsigned active_mask, int max_se,
                               const std::vector<std::array<int, kNumSubstreams>>& group_len) {
  MuxRequester mux(active_mask, max_se);
  std::vector<MuxWord> order;
  std::array<int, kNumSubstreams> count{};
  auto take = [&](const std::vector<int>& words, int step) {
    for (int k : words) order.push_back({k, count[k]++, step});
  };
  take(mux.start(), -1);
  const int groups = static_cast<int>(group_len.size());
  for (int n = 0; n < groups; ++n) take(mux.after_group(group_len[n], n == groups - 1), n);
  return order;
}

// SLICE STREAM
SliceStream build_slice_stream(const Derived& drv, unsigned active_mask,
                               const std::array<BitBuffer, kNumSubstreams>& ss,
                               const std::vector<std::array<int, kNumSubstreams>>& group_len) {
  SliceStream out;
  out.words = mux_order(active_mask, drv.max_se, group_len);
  std::vector<uint8_t> bits;
  bits.reserve(static_cast<size_t>(drv.SB));
  for (const MuxWord& word : out.words) {
    out.word_pos[word.ss].push_back(static_cast<long>(bits.size()));
    const size_t base = static_cast<size_t>(word.index) * kMuxWordBits;
    for (int b = 0; b < kMuxWordBits; ++b) bits.push_back(static_cast<uint8_t>(ss[word.ss].bit(base + b)));
  }
  if (bits.size() > static_cast<size_t>(drv.SB)) out.overflow = true;
  bits.resize(static_cast<size_t>(drv.SB), 0);
  out.bytes.assign(static_cast<size_t>(drv.SB) / 8, 0);
  for (size_t b = 0; b < bits.size(); ++b)
    if (bits[b]) out.bytes[b / 8] |= static_cast<uint8_t>(0x80u >> (b % 8));
  return out;
}

void fill_end_bits(const Derived& drv, const SlicePlan& plan, const SliceStream& stream,
                   const std::vector<std::array<int, kNumSubstreams>>& group_len,
                   std::vector<GroupTrace>& traces) {
  std::array<long, kNumSubstreams> end{};
  for (size_t n = 0; n < group_len.size(); ++n) {
    long last = -1;
    bool missing = false;
    for (int k = 0; k < kNumSubstreams; ++k) {
      if (group_len[n][k] == 0) continue;
      end[k] += group_len[n][k];
      const size_t word = static_cast<size_t>((end[k] - 1) / kMuxWordBits);
      if (word >= stream.word_pos[k].size()) {
        missing = true;
        continue;
      }
      last = std::max(last, stream.word_pos[k][word] + kMuxWordBits);
    }
    if (missing) last = -1;
    traces[n].end_bit = last;
    const auto it = std::lower_bound(plan.R.begin(), plan.R.end(), static_cast<int>(std::max(last, 0L)));
    traces[n].due_slot = drv.Drb + static_cast<int>(it - plan.R.begin());
  }
}

// OUTPUT BEATS
std::vector<Beat> to_beats(const std::vector<uint8_t>& stream, const std::vector<Packet>& packets) {
  std::vector<Beat> beats;
  for (size_t p = 0; p < packets.size(); ++p) {
    const Packet& pkt = packets[p];
    for (size_t at = 0; at < pkt.length; at += kBeatBytes) {
      Beat beat;
      const size_t n = std::min(static_cast<size_t>(kBeatBytes), pkt.length - at);
      for (size_t b = 0; b < n; ++b) beat.data |= static_cast<uint64_t>(stream[pkt.offset + at + b]) << (8 * b);
      beat.keep = static_cast<uint8_t>((1u << n) - 1);
      beat.last = at + n == pkt.length;
      beat.user = p == 0 && at == 0;
      beats.push_back(beat);
    }
  }
  return beats;
}

}  // namespace udc
