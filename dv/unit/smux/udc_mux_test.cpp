#include <algorithm>
#include <deque>
#include <map>
#include <memory>

#include "Vudc_mux_tb.h"
#include "udc_unit.h"

using namespace udc_unit;

namespace {

constexpr int kIdleSlotCycles = 3;
constexpr int kOfferDelay = 20;  // loop exit to the slot's bytes in rbuf_pkt_count
constexpr int kFrameStartStall = 1500;  // link stall from each later frame's first group
constexpr int kHoldSpread = 32;         // cycles over which a link hold is released
constexpr int kHoldLead = 6;            // release point of a one-slice hold, in groups before the slice end

// SCENARIOS
// Group lengths and substream bits come from the model encoder's slices, or are drawn
// with the model's rate controller so that every slice keeps its budget.
enum class Source { Model, Random, Min, Max, Tail };
enum class Link { Ready, Random, Stalls, FrameStart, SliceHold };

struct FrameSpec {
  int set;
  udc::Config cfg;
  Source source;
  Content content;
};

struct Scenario {
  std::string name;
  std::vector<FrameSpec> frames;
  Link link;
  int gap_percent;
  int split_percent;  // slice ends whose last word and lengths follow a cycle later
  int tail_percent;   // slice ends whose padded last word follows the lengths by a cycle
  int lead_terms = 0;  // due terms of the next slice some slice end must find, 0 for no check
};

udc::Config chroma420(udc::Config cfg) {
  cfg.ycbcr = true;
  cfg.chroma = udc::kChroma420;
  return cfg;
}

std::vector<Scenario> scenarios() {
  std::vector<Scenario> list;
  list.push_back({"mux_l16",
                  {{0, make_config(16, 8, 137, false, 8, 4), Source::Model, Content::Natural},
                   {1, make_config(16, 10, 192, true, 8, 4), Source::Random, Content::Natural},
                   {0, make_config(16, 12, 192, false, 8, 4), Source::Model, Content::Noise},
                   {1, make_config(16, 10, 192, true, 8, 4), Source::Min, Content::Natural},
                   {0, make_config(16, 8, 128, false, 8, 4), Source::Max, Content::Natural}},
                  Link::Ready,
                  15,
                  50,
                  0});
  list.push_back({"mux_l20",
                  {{0, make_config(20, 12, 137, false, 8, 4), Source::Random, Content::Natural},
                   {1, make_config(20, 8, 128, true, 8, 4), Source::Model, Content::Flat},
                   {0, make_config(20, 10, 160, false, 16, 2), Source::Min, Content::Natural},
                   {1, make_config(20, 8, 128, true, 8, 4), Source::Max, Content::Natural}},
                  Link::Random,
                  15,
                  50,
                  0});
  list.push_back({"mux_l1024",
                  {{0, make_config(1024, 10, 100, false, 8, 1), Source::Model, Content::Natural},
                   {1, make_config(1024, 8, 96, true, 8, 1), Source::Max, Content::Noise},
                   {0, make_config(1024, 10, 100, false, 8, 1), Source::Min, Content::Natural}},
                  Link::Ready,
                  5,
                  50,
                  0});
  list.push_back({"mux_backpressure",
                  {{0, make_config(24, 8, 160, false, 8, 4), Source::Random, Content::Natural},
                   {1, make_config(1024, 8, 192, false, 8, 1), Source::Max, Content::Natural},
                   {0, make_config(24, 8, 160, false, 8, 4), Source::Max, Content::Natural},
                   {1, make_config(1024, 8, 192, false, 8, 1), Source::Model, Content::Noise}},
                  Link::Stalls,
                  5,
                  50,
                  0});
  list.push_back({"mux_420",
                  {{0, chroma420(make_config(20, 8, 160, true, 8, 4)), Source::Random, Content::Natural},
                   {1, make_config(20, 8, 137, true, 8, 2), Source::Random, Content::Natural},
                   {0, chroma420(make_config(100, 10, 128, true, 8, 2)), Source::Min, Content::Natural}},
                  Link::Ready,
                  10,
                  50,
                  0});
  // Sets of very different Drb alternate, so a slice can be due before the one ahead has left.
  list.push_back({"mux_sets",
                  {{0, make_config(1024, 10, 100, false, 8, 1), Source::Model, Content::Natural},
                   {1, make_config(100, 8, 128, true, 8, 2), Source::Random, Content::Natural},
                   {0, make_config(16, 12, 192, false, 8, 2), Source::Min, Content::Natural},
                   {1, make_config(1024, 8, 137, true, 8, 1), Source::Max, Content::Natural},
                   {0, make_config(20, 8, 128, false, 8, 2), Source::Random, Content::Natural},
                   {1, with_columns(make_config(256, 10, 137, false, 8, 1), 4), Source::Model, Content::Noise},
                   {0, with_columns(make_config(100, 8, 128, true, 8, 2), 2), Source::Max, Content::Natural}},
                  Link::Ready,
                  5,
                  50,
                  20});
  // The padded last word of a slice follows the slice's last lengths by a cycle.
  list.push_back({"mux_tail_after",
                  {{0, make_config(16, 8, 137, false, 8, 4), Source::Model, Content::Natural},
                   {1, make_config(20, 10, 192, true, 8, 4), Source::Random, Content::Natural},
                   {0, make_config(16, 8, 137, false, 8, 4), Source::Min, Content::Natural}},
                  Link::Ready,
                  10,
                  0,
                  100});
  // A set with a large interleave backlog before the set with the smallest lag budget.
  // The link stalls as each later frame starts, so the backlog of the frame before
  // outgrows the new set's budget but not its own: a hold without UNDERFLOW.
  list.push_back({"mux_small_lag",
                  {{0, with_columns(make_config(1024, 12, 192, false, 8, 1), 4), Source::Max, Content::Natural},
                   {1, make_config(1024, 12, 192, false, 8, 1), Source::Max, Content::Natural},
                   {0, with_columns(make_config(1024, 12, 192, false, 8, 1), 4), Source::Random, Content::Natural},
                   {1, make_config(1024, 12, 192, false, 8, 1), Source::Max, Content::Natural}},
                  Link::FrameStart,
                  5,
                  50,
                  0});
  // Slices of odd byte counts end inside a fetch, and a stalled link then takes a beat a cycle.
  list.push_back({"mux_odd_ends",
                  {{0, make_config(20, 8, 130, false, 9, 6), Source::Random, Content::Natural},
                   {1, make_config(20, 8, 130, false, 9, 6), Source::Max, Content::Natural},
                   {0, make_config(20, 8, 130, false, 9, 6), Source::Min, Content::Natural}},
                  Link::Stalls,
                  5,
                  50,
                  0});
  // Every group is at the padded minimum except the first half of those whose steps wait for
  // the slice end, which take Smax. Their large steps drain slower than the step queue fills,
  // so the small steps behind them are popped two at a time with more queued.
  list.push_back({"mux_tail_pairs",
                  {{0, make_config(100, 12, 192, false, 8, 2), Source::Tail, Content::Natural},
                   {1, make_config(32, 12, 192, true, 8, 4), Source::Tail, Content::Natural},
                   {0, make_config(1024, 12, 192, false, 8, 1), Source::Tail, Content::Natural}},
                  Link::Ready,
                  5,
                  50,
                  0});
  // A set of Drb 42 follows one of Drb 77, so when the older slice's last term falls due,
  // about 35 terms of the next slice are due already, but not all 128.
  list.push_back({"mux_drb_drop",
                  {{0, make_config(100, 8, 128, false, 8, 2), Source::Random, Content::Natural},
                   {1, make_config(48, 8, 128, false, 8, 2), Source::Random, Content::Natural}},
                  Link::Ready,
                  5,
                  50,
                  20,
                  8});
  // Short slices under a link held across one or two slice ends: a slice record written in
  // the cycle the fetch finishes the slice one or two ahead of it.
  list.push_back({"mux_record_race",
                  {{0, make_config(16, 8, 137, false, 8, 64), Source::Random, Content::Natural},
                   {1, make_config(20, 10, 160, true, 8, 64), Source::Random, Content::Natural},
                   {0, make_config(16, 8, 192, false, 8, 64), Source::Max, Content::Natural},
                   {1, make_config(16, 12, 192, false, 8, 64), Source::Min, Content::Natural},
                   {0, make_config(24, 10, 128, false, 8, 64), Source::Random, Content::Natural},
                   {1, make_config(16, 10, 160, true, 8, 64), Source::Random, Content::Natural},
                   {0, make_config(20, 8, 137, false, 8, 64), Source::Max, Content::Natural},
                   {1, make_config(16, 8, 128, false, 8, 64), Source::Random, Content::Natural}},
                  Link::SliceHold,
                  5,
                  50,
                  20});
  return list;
}

// SLICES
struct SliceData {
  int frame = 0;
  int set = 0;
  std::vector<Tag> tags;
  std::vector<std::array<int, udc::kNumSubstreams>> len;  // stuffing included
  std::array<std::vector<uint8_t>, udc::kNumSubstreams> bits;
  std::vector<uint16_t> words;  // expected mux words in order
  std::vector<uint8_t> bytes;   // expected slice stream
  std::vector<int> due_slot;    // slot that makes each byte due
};

struct Frame {
  udc::Config cfg;
  udc::Derived drv;
  int set;
};

// One cycle of the coder's output
struct EcBeat {
  std::array<std::vector<uint16_t>, udc::kNumSubstreams> words;
  std::array<bool, udc::kNumSubstreams> last{};
  bool len_valid = false;
  Tag tag;
  std::array<int, udc::kNumSubstreams> len{};
};

uint16_t word_of(const std::vector<uint8_t>& bits, int index) {
  uint16_t w = 0;
  for (int b = 0; b < udc::kMuxWordBits; ++b) {
    const size_t pos = static_cast<size_t>(index) * udc::kMuxWordBits + b;
    w = static_cast<uint16_t>((w << 1) | (pos < bits.size() ? bits[pos] : 0));
  }
  return w;
}

class MuxTest {
 public:
  MuxTest(const Scenario& sc, const Args& args, Vudc_mux_tb* top, VerilatedContext* ctx)
      : sc_(sc), args_(args), top_(top), clock_(ctx, top), verdict_("smux/" + sc.name), rng_(args.seed) {}

  int run();

 private:
  void build();
  void model_slices(size_t f);
  void random_slices(size_t f);
  void finish_slice(SliceData& s, const Frame& frame, const udc::SlicePlan& plan);
  std::vector<EcBeat> ec_beats(long group);
  void drive_idle();
  void check_words(uint64_t cycle);
  void take_bytes(uint64_t cycle);
  void count_slot(uint64_t cycle, int group_slice);
  void check_offer(uint64_t cycle);
  long due_backlog(uint64_t cycle) const;
  void check_stop(uint64_t cycle, bool underflow);
  void slice_closed();
  void hold_release(uint64_t cycle, int slice, int n);
  std::string count_lead_terms();

  const Scenario& sc_;
  Args args_;
  Vudc_mux_tb* top_;
  Clock<Vudc_mux_tb> clock_;
  Verdict verdict_;
  std::mt19937_64 rng_;
  std::deque<Frame> frames_;
  std::vector<SliceData> slices_;
  std::vector<std::pair<int, int>> groups_;  // slice, n
  Bits cfg_bits_{kCfgSets * cfg_layout().total()};

  // coder state
  std::array<long, udc::kNumSubstreams> ec_bits_{};
  // expected output
  std::vector<uint16_t> word_stream_;
  std::vector<long> word_slice_end_;  // index one past the last word of each slice
  std::vector<uint8_t> byte_stream_;
  std::vector<long> byte_slice_end_;
  size_t word_pos_ = 0;
  size_t byte_pos_ = 0;
  size_t slice_of_word_ = 0;
  long zero_words_ = 0;
  long stop_cycles_ = 0;
  bool stop_prev_ = false;
  long stop_rises_ = 0;
  long underflows_ = 0;
  long stall_cycles_ = 0;
  int stall_left_ = 0;
  long closed_slices_ = 0;  // slices whose last lengths went to the mux
  long hold_start_ = -1;  // slice whose last lengths started the hold
  long hold_release_slice_ = -1;
  uint64_t hold_until_ = 0;
  bool holding_ = false;

  // drain schedule of the specification
  std::vector<std::vector<uint64_t>> slot_cycles_;  // per slice
  size_t finished_ = 0;                             // slices whose last group has its slot
  uint64_t last_slot_ = 0;
};

// A slice's first slots are its own groups. Once its last group is in, every group of
// the column and every idle slot counts for it until all its bits are due.
void MuxTest::count_slot(uint64_t cycle, int group_slice) {
  bool owing = false;
  for (size_t s = 0; s < finished_; ++s)
    owing = owing || static_cast<long>(slot_cycles_[s].size()) <= slices_[s].due_slot.back();
  const bool idle_slot = group_slice < 0 && owing && cycle >= last_slot_ + kIdleSlotCycles;
  if (group_slice < 0 && !idle_slot) return;
  last_slot_ = cycle;
  for (size_t s = 0; s < finished_; ++s)
    if (static_cast<long>(slot_cycles_[s].size()) <= slices_[s].due_slot.back()) slot_cycles_[s].push_back(cycle);
  if (group_slice >= 0 && static_cast<size_t>(group_slice) >= finished_) {
    slot_cycles_.resize(std::max(slot_cycles_.size(), static_cast<size_t>(group_slice) + 1));
    slot_cycles_[group_slice].push_back(cycle);
  }
}

// Bytes due by the slot schedule, up to a beat from the head of the stream. On a
// ready link the offer must be exactly that, and it may never be more. An offer
// that ends with the head slice is accepted too, as the bytes of the next slice
// need not be in the window yet.
void MuxTest::check_offer(uint64_t cycle) {
  int due = 0;
  int due_head = -1;  // due bytes up to the end of the head slice, when it ends in the beat
  size_t slice = 0;
  for (size_t pos = byte_pos_; pos < byte_stream_.size() && due < udc::kBeatBytes; ++pos, ++due) {
    while (static_cast<long>(pos) >= byte_slice_end_[slice]) ++slice;
    if (pos > byte_pos_ && static_cast<long>(pos) == (slice == 0 ? 0 : byte_slice_end_[slice - 1]) && due_head < 0)
      due_head = due;
    const long base = slice == 0 ? 0 : byte_slice_end_[slice - 1];
    const long index = slices_[slice].due_slot[pos - base];
    if (slice >= slot_cycles_.size() || index >= static_cast<long>(slot_cycles_[slice].size())) break;
    if (cycle < slot_cycles_[slice][index] + kOfferDelay) break;
  }
  const int offered = top_->rbuf_pkt_count;
  verdict_.count_check();
  if (offered > due || offered != due) {
    size_t head = 0;
    while (static_cast<long>(byte_pos_) >= byte_slice_end_[head]) ++head;
    const long base = head == 0 ? 0 : byte_slice_end_[head - 1];
    verdict_.mismatch(cycle, static_cast<long>(byte_pos_) - base,
                      "rbuf_pkt_count at the head of slice " + std::to_string(head), offered, due, "byte");
    if (args_.verbose) {
      for (size_t pos = byte_pos_; pos < byte_pos_ + udc::kBeatBytes && pos < byte_stream_.size(); ++pos) {
        size_t sl = 0;
        while (static_cast<long>(pos) >= byte_slice_end_[sl]) ++sl;
        const long b0 = sl == 0 ? 0 : byte_slice_end_[sl - 1];
        const long index = slices_[sl].due_slot[pos - b0];
        const bool known = sl < slot_cycles_.size() && index < static_cast<long>(slot_cycles_[sl].size());
        std::printf("  slice %zu byte %ld due slot %ld cycle %ld\n", sl, static_cast<long>(pos) - b0, index,
                    known ? static_cast<long>(slot_cycles_[sl][index]) + kOfferDelay : -1L);
      }
    }
  }
}

// Due bytes not yet taken, from the head of the stream
long MuxTest::due_backlog(uint64_t cycle) const {
  long backlog = 0;
  size_t slice = 0;
  for (size_t pos = byte_pos_; pos < byte_stream_.size(); ++pos) {
    while (static_cast<long>(pos) >= byte_slice_end_[slice]) ++slice;
    const long base = slice == 0 ? 0 : byte_slice_end_[slice - 1];
    const long index = slices_[slice].due_slot[pos - base];
    if (slice >= slot_cycles_.size() || index >= static_cast<long>(slot_cycles_[slice].size())) break;
    if (cycle < slot_cycles_[slice][index] + kOfferDelay) break;
    ++backlog;
  }
  return backlog;
}

// The rate buffer absorbs a link that falls behind by up to the lag budget on top of
// the interleave backlog, which this bench cannot tell from a stall. So the input may
// stop only once the due bytes not taken exceed lag + Bint. Across a set change the
// smaller allowance of the head slice's and the newest slice's frames applies to the
// stop, and UNDERFLOW needs the head slice's own allowance to be exceeded.
void MuxTest::check_stop(uint64_t cycle, bool underflow) {
  const long backlog = due_backlog(cycle);
  size_t head = 0;
  while (static_cast<long>(byte_pos_) >= byte_slice_end_[head]) ++head;
  const size_t newest = slot_cycles_.empty() ? head : slot_cycles_.size() - 1;
  const udc::Derived& head_drv = frames_[slices_[head].frame].drv;
  const udc::Derived& newest_drv = frames_[slices_[newest].frame].drv;
  const int head_allowance = head_drv.lag + head_drv.Bint;
  const int allowance = std::min(head_allowance, newest_drv.lag + newest_drv.Bint);
  const std::string what = underflow ? "rbuf_stat_underflow" : "rbuf_ife_stop";
  const int limit = underflow ? head_allowance : allowance;
  verdict_.count_check();
  if (8 * backlog <= limit)
    verdict_.error(cycle, what + " raised with " + std::to_string(8 * backlog) +
                              " due bits not taken, within lag + Bint of " + std::to_string(limit));
}

void MuxTest::finish_slice(SliceData& s, const Frame& frame, const udc::SlicePlan& plan) {
  const udc::Format fmt = udc::make_format(frame.cfg);
  const std::vector<udc::MuxWord> order = udc::mux_order(fmt.active_mask, frame.drv.max_se, s.len);
  std::vector<uint8_t> stream;
  for (const udc::MuxWord& w : order) {
    const uint16_t value = word_of(s.bits[w.ss], w.index);
    if (static_cast<size_t>(w.index) * udc::kMuxWordBits >= s.bits[w.ss].size()) ++zero_words_;
    s.words.push_back(value);
    for (int b = udc::kMuxWordBits - 1; b >= 0; --b) stream.push_back(static_cast<uint8_t>((value >> b) & 1));
  }
  if (stream.size() > static_cast<size_t>(frame.drv.SB)) throw std::logic_error("stimulus: slice words exceed SB");
  stream.resize(static_cast<size_t>(frame.drv.SB), 0);
  s.bytes.assign(stream.size() / 8, 0);
  for (size_t b = 0; b < stream.size(); ++b)
    if (stream[b]) s.bytes[b / 8] |= static_cast<uint8_t>(0x80u >> (b % 8));

  // slot Drb + n makes the bits up to R(n) due
  int n = 0;
  for (size_t b = 0; b < s.bytes.size(); ++b) {
    while (plan.R[n] < 8 * static_cast<long>(b + 1)) ++n;
    s.due_slot.push_back(frame.drv.Drb + n);
  }
}

// Slices of the model encoder: the substream bits are read back from the stream.
void MuxTest::model_slices(size_t f) {
  const FrameSpec& spec = sc_.frames[f];
  const Frame& frame = frames_[f];
  const udc::Picture pic = make_picture(frame.cfg, spec.content, rng_);
  const udc::EncodeResult enc = udc::encode(frame.cfg, pic);
  if (enc.status != udc::Status::Ok) throw std::runtime_error("model does not encode the frame");
  const int rows = frame.cfg.pic_height / frame.cfg.slice_height;
  for (int row = 0; row < rows; ++row) {
    const udc::SliceResult& res = enc.slices[static_cast<size_t>(row) * frame.drv.m];
    const udc::SlicePlan plan = udc::make_slice_plan(frame.cfg, frame.drv, row);
    SliceData s;
    s.frame = static_cast<int>(f);
    s.set = frame.set;
    s.tags = slice_tags(frame.drv, plan, frame.set, row, rows);
    std::array<long, udc::kNumSubstreams> total{};
    for (const udc::GroupTrace& tr : res.groups) {
      s.len.push_back(tr.ss_len);
      for (int k = 0; k < udc::kNumSubstreams; ++k) total[k] += tr.ss_len[k];
    }
    for (int k = 0; k < udc::kNumSubstreams; ++k) s.bits[k].assign(static_cast<size_t>(total[k]), 0);
    for (size_t w = 0; w < res.words.size(); ++w) {
      const udc::MuxWord& mw = res.words[w];
      for (int b = 0; b < udc::kMuxWordBits; ++b) {
        const size_t pos = static_cast<size_t>(mw.index) * udc::kMuxWordBits + b;
        if (pos >= s.bits[mw.ss].size()) continue;
        const size_t sb = w * udc::kMuxWordBits + b;
        s.bits[mw.ss][pos] = (res.bytes[sb / 8] >> (7 - sb % 8)) & 1;
      }
    }
    finish_slice(s, frame, plan);
    if (s.bytes != res.bytes) throw std::logic_error("stimulus: rebuilt slice differs from the model's stream");
    slices_.push_back(std::move(s));
  }
}

// Drawn lengths: a legal group size at the model's QP, split over the active substreams.
void MuxTest::random_slices(size_t f) {
  const FrameSpec& spec = sc_.frames[f];
  const Frame& frame = frames_[f];
  const udc::Config& cfg = frame.cfg;
  const udc::Derived& drv = frame.drv;
  const int rows = cfg.pic_height / cfg.slice_height;
  for (int row = 0; row < rows; ++row) {
    const udc::SlicePlan plan = udc::make_slice_plan(cfg, drv, row);
    udc::RateController rc(cfg, drv, plan);
    SliceData s;
    s.frame = static_cast<int>(f);
    s.set = frame.set;
    s.tags = slice_tags(drv, plan, frame.set, row, rows);
    for (int n = 0; n < drv.Ns; ++n) {
      const udc::GroupLayout& layout = plan.layout[n];
      const int qp = rc.request_qp(n, rng_() % 4 == 0);
      const int smax = rc.smax_of(n, qp);
      std::array<int, udc::kNumSubstreams> len{};
      std::array<int, udc::kNumSubstreams> floor_len{};
      for (int c = 0; c < udc::kNumComp; ++c)
        if (layout.unit[c].present) floor_len[layout.unit[c].ss] += layout.unit[c].len_min;
      floor_len[0] = std::max(floor_len[0], udc::kMinUnitBits);
      int spare = 0;
      for (int k = 0; k < udc::kNumSubstreams; ++k) spare -= floor_len[k];
      spare += smax;
      if (spare < 0) throw std::logic_error("stimulus: Smax below the padded minimum");
      int extra = 0;
      switch (spec.source) {
        case Source::Min: extra = 0; break;
        case Source::Max: extra = spare; break;
        case Source::Tail: {
          const int tail_start = drv.Ns - drv.M - 1;
          extra = n >= tail_start && n < tail_start + (drv.M + 1) / 2 ? spare : 0;
          break;
        }
        default: extra = static_cast<int>(rng_() % (spare + 1)); break;
      }
      len = floor_len;
      // spread the extra bits over the substreams that carry units, up to maxSe each
      for (int guard = 0; extra > 0 && guard < 1000; ++guard) {
        const int k = static_cast<int>(rng_() % udc::kNumSubstreams);
        if (floor_len[k] == 0 || len[k] >= drv.max_se) continue;
        const int add = std::min({extra, drv.max_se - len[k], 1 + static_cast<int>(rng_() % 12)});
        len[k] += add;
        extra -= add;
      }
      const int size = len[0] + len[1] + len[2];
      len[0] += rc.report_size(n, size);
      if (len[0] > drv.max_se) throw std::logic_error("stimulus: substream 0 above maxSe");
      s.len.push_back(len);
      for (int k = 0; k < udc::kNumSubstreams; ++k)
        for (int b = 0; b < len[k]; ++b) s.bits[k].push_back(static_cast<uint8_t>(rng_() & 1));
    }
    finish_slice(s, frame, plan);
    slices_.push_back(std::move(s));
  }
}

void MuxTest::build() {
  for (size_t f = 0; f < sc_.frames.size(); ++f) {
    const FrameSpec& spec = sc_.frames[f];
    udc::Derived drv;
    const udc::Status status = udc::derive(spec.cfg, drv, udc::ImplSupports::all());
    if (status != udc::Status::Ok) {
      std::fprintf(stderr, "configuration of frame %zu is not valid: %s\n", f, udc::status_name(status));
      std::exit(2);
    }
    frames_.push_back({spec.cfg, drv, spec.set});
    if (spec.source == Source::Model)
      model_slices(f);
    else
      random_slices(f);
  }
  for (size_t s = 0; s < slices_.size(); ++s) {
    for (size_t n = 0; n < slices_[s].len.size(); ++n) groups_.push_back({static_cast<int>(s), static_cast<int>(n)});
    word_stream_.insert(word_stream_.end(), slices_[s].words.begin(), slices_[s].words.end());
    word_slice_end_.push_back(static_cast<long>(word_stream_.size()));
    byte_stream_.insert(byte_stream_.end(), slices_[s].bytes.begin(), slices_[s].bytes.end());
    byte_slice_end_.push_back(static_cast<long>(byte_stream_.size()));
  }
}

// CODER OUTPUT OF ONE GROUP
// Words complete with the group go with its lengths. A slice's last group closes the open
// word of every substream, flagged as the last, sometimes one cycle after the other words.
std::vector<EcBeat> MuxTest::ec_beats(long group) {
  const SliceData& s = slices_[groups_[group].first];
  const int n = groups_[group].second;
  const bool last = n == static_cast<int>(s.len.size()) - 1;
  EcBeat full;
  EcBeat tail;
  bool need_split = false;
  for (int k = 0; k < udc::kNumSubstreams; ++k) {
    const long before = ec_bits_[k];
    const long after = before + s.len[n][k];
    for (long w = before / udc::kMuxWordBits; w < after / udc::kMuxWordBits; ++w)
      full.words[k].push_back(word_of(s.bits[k], static_cast<int>(w)));
    if (last && after > 0) {
      if (after % udc::kMuxWordBits != 0) {
        tail.words[k].push_back(word_of(s.bits[k], static_cast<int>(after / udc::kMuxWordBits)));
        tail.last[k] = true;
      } else {
        full.last[k] = true;
      }
      if (full.words[k].size() + tail.words[k].size() > 4) need_split = true;
    }
    ec_bits_[k] = last ? 0 : after;
  }
  for (int k = 0; k < udc::kNumSubstreams; ++k)
    if (full.last[k] && full.words[k].empty()) throw std::logic_error("stimulus: slice end on a word sent earlier");
  bool any_full = false;
  bool any_tail = false;
  for (int k = 0; k < udc::kNumSubstreams; ++k) {
    any_full = any_full || !full.words[k].empty();
    any_tail = any_tail || !tail.words[k].empty();
  }
  // The padded word goes with the other words, or a cycle before or after the lengths.
  const bool tail_after = last && any_tail && static_cast<int>(rng_() % 100) < sc_.tail_percent;
  const bool split = last && any_tail &&
                     (tail_after || (any_full && (need_split || static_cast<int>(rng_() % 100) < sc_.split_percent)));
  EcBeat& closing = split && !tail_after ? tail : full;
  if (!split) {
    for (int k = 0; k < udc::kNumSubstreams; ++k) {
      full.words[k].insert(full.words[k].end(), tail.words[k].begin(), tail.words[k].end());
      full.last[k] = full.last[k] || tail.last[k];
    }
  }
  closing.len_valid = true;
  closing.tag = s.tags[n];
  closing.len = s.len[n];
  if (split) return {full, tail};
  return {full};
}

void MuxTest::drive_idle() {
  top_->ec_smux_count = 0;
  to_port(top_->ec_smux_words, Bits(udc::kNumSubstreams * 4 * udc::kMuxWordBits));
  top_->ec_smux_word_last = 0;
  top_->ec_smux_len_valid = 0;
  top_->ec_smux_len = 0;
  top_->pred_rbuf_slot_valid = 0;
  top_->pred_rbuf_slot_tag = 0;
  top_->pkt_rbuf_take = 0;
}

// MUX WORDS
void MuxTest::check_words(uint64_t cycle) {
  const int count = top_->smux_rbuf_count;
  if (count > 4) {
    verdict_.error(cycle, "smux_rbuf_count above 4");
    return;
  }
  for (int i = 0; i < count; ++i) {
    const uint16_t got = static_cast<uint16_t>(top_->smux_rbuf_words >> (16 * i));
    verdict_.count_check();
    if (word_pos_ >= word_stream_.size()) {
      verdict_.error(cycle, "mux word beyond the last slice");
      return;
    }
    const long index = static_cast<long>(word_pos_) - (slice_of_word_ ? word_slice_end_[slice_of_word_ - 1] : 0);
    if (got != word_stream_[word_pos_])
      verdict_.mismatch(cycle, index, "value in slice " + std::to_string(slice_of_word_), got, word_stream_[word_pos_],
                        "mux word");
    ++word_pos_;
    const bool slice_end = static_cast<long>(word_pos_) == word_slice_end_[slice_of_word_];
    if (slice_end) {
      verdict_.count_check();
      if (i != count - 1 || !top_->smux_rbuf_slice_last)
        verdict_.mismatch(cycle, index, "smux_rbuf_slice_last at the end of slice " + std::to_string(slice_of_word_),
                          top_->smux_rbuf_slice_last && i == count - 1, 1, "mux word");
      ++slice_of_word_;
    } else if (i == count - 1 && top_->smux_rbuf_slice_last) {
      verdict_.mismatch(cycle, index, "smux_rbuf_slice_last inside slice " + std::to_string(slice_of_word_), 1, 0,
                        "mux word");
    }
  }
}

// LINK
void MuxTest::take_bytes(uint64_t cycle) {
  const int offered = top_->rbuf_pkt_count;
  int take = offered;
  switch (sc_.link) {
    case Link::Ready: break;
    case Link::Random: take = static_cast<int>(rng_() % (offered + 1)); break;
    case Link::FrameStart:
      if (stall_left_ > 0) {
        --stall_left_;
        take = 0;
        ++stall_cycles_;
      }
      break;
    case Link::SliceHold:
      // a stopped input would never end the slice the hold waits for
      if (holding_ && (cycle >= hold_until_ || top_->rbuf_ife_stop)) holding_ = false;
      if (holding_) {
        take = 0;
        ++stall_cycles_;
      }
      break;
    case Link::Stalls:
      if (stall_left_ == 0 && rng_() % 400 == 0) stall_left_ = 100 + static_cast<int>(rng_() % 2500);
      if (stall_left_ > 0) {
        --stall_left_;
        take = 0;
        ++stall_cycles_;
      }
      break;
  }
  top_->pkt_rbuf_take = static_cast<uint8_t>(take);
  for (int i = 0; i < take; ++i) {
    const uint8_t got = static_cast<uint8_t>(top_->rbuf_pkt_data >> (8 * i));
    verdict_.count_check();
    if (byte_pos_ >= byte_stream_.size()) {
      verdict_.error(cycle, "rate buffer byte beyond the last slice");
      return;
    }
    size_t slice = 0;
    while (static_cast<long>(byte_pos_) >= byte_slice_end_[slice]) ++slice;
    const long base = slice == 0 ? 0 : byte_slice_end_[slice - 1];
    // never before its slot has reached the rate buffer
    const long due_index = slices_[slice].due_slot[byte_pos_ - base];
    verdict_.count_check();
    if (slice >= slot_cycles_.size() || due_index >= static_cast<long>(slot_cycles_[slice].size()) ||
        cycle < slot_cycles_[slice][due_index] + kOfferDelay)
      verdict_.error(cycle, "byte " + std::to_string(byte_pos_ - base) + " of slice " + std::to_string(slice) +
                                " sent before its slot " + std::to_string(due_index));
    if (got != byte_stream_[byte_pos_])
      verdict_.mismatch(cycle, static_cast<long>(byte_pos_) - base, "value in slice " + std::to_string(slice), got,
                        byte_stream_[byte_pos_], "byte");
    ++byte_pos_;
  }
}

// The link holds from the last lengths of one slice until a drawn cycle near the end of
// the next slice or the one after it, so the fetch is one or two slices behind the mux and
// finishes its slice close to the cycle the mux ends a later one. After a hold across one
// slice end the fetch needs more cycles to finish, so its release is drawn earlier.
void MuxTest::slice_closed() {
  const long slice = closed_slices_++;
  if (sc_.link != Link::SliceHold || holding_ || slice % 3 != 0) return;
  // a set is rewritten only after its frame has left, so a hold stays inside its frame
  if (slice + 2 >= static_cast<long>(slices_.size()) || slices_[slice + 2].frame != slices_[slice].frame) return;
  holding_ = true;
  hold_until_ = UINT64_MAX;
  hold_start_ = slice;
  hold_release_slice_ = slice + 1 + static_cast<long>(rng_() % 2);
}

void MuxTest::hold_release(uint64_t cycle, int slice, int n) {
  if (!holding_ || slice != hold_release_slice_ || hold_until_ != UINT64_MAX) return;
  const int lead = slice == hold_start_ + 1 ? kHoldLead : 0;
  if (n == static_cast<int>(slices_[slice].len.size()) - 1 - lead) hold_until_ = cycle + rng_() % kHoldSpread;
}

// TERMS DUE AT A SLICE END
// When a slice's last term falls due, the next slice has its own slots from
// the schedule, and each slot from its Drb on makes one of its terms due.
// After a set change to a smaller Drb several can be due at that point, and the
// rate buffer must take them over at once.
std::string MuxTest::count_lead_terms() {
  int most = 0;
  long several = 0;
  for (size_t s = 0; s + 1 < slot_cycles_.size() && s + 1 < slices_.size(); ++s) {
    const long last_term_slot = slices_[s].due_slot.back();
    if (static_cast<long>(slot_cycles_[s].size()) <= last_term_slot) continue;
    const uint64_t end = slot_cycles_[s][static_cast<size_t>(last_term_slot)];
    const std::vector<uint64_t>& next = slot_cycles_[s + 1];
    const long slots = std::upper_bound(next.begin(), next.end(), end) - next.begin();
    const long next_terms = slices_[s + 1].due_slot.back() - frames_[slices_[s + 1].frame].drv.Drb + 1;
    const long due = std::min(next_terms, std::max(0L, slots - frames_[slices_[s + 1].frame].drv.Drb));
    most = std::max(most, static_cast<int>(due));
    if (due >= 2) ++several;
  }
  if (sc_.lead_terms > 0 && most < sc_.lead_terms)
    verdict_.error(clock_.cycle(), "no slice end found " + std::to_string(sc_.lead_terms) +
                                       " terms of the next slice due, so the scenario misses its case");
  return std::to_string(several) + " slice ends with two or more terms of the next slice due (at most " +
         std::to_string(most) + ")";
}

// RUN
int MuxTest::run() {
  top_->eval();
  check_width("udc_cfg_t", cfg_layout().total(), top_->tb_cfg_bits);
  check_width("udc_gtag_t", tag_layout().total(), top_->tb_tag_bits);
  check_width("udc_glen_t", glen_layout().total(), top_->tb_glen_bits);
  build();

  std::vector<int> set_frame(kCfgSets, -1);
  for (size_t f = 0; f < frames_.size(); ++f) {
    const int set = frames_[f].set;
    if (set_frame[set] >= 0) continue;
    set_frame[set] = static_cast<int>(f);
    pack_cfg(cfg_bits_, set, frames_[f].cfg, frames_[f].drv);
  }
  to_port(top_->cfg_sets, cfg_bits_);

  drive_idle();
  top_->rst_n = 0;
  for (int i = 0; i < 16; ++i) {
    clock_.settle();
    clock_.edge();
  }
  top_->rst_n = 1;
  for (int i = 0; i < 10; ++i) {
    clock_.settle();
    clock_.edge();
  }

  const long total = static_cast<long>(groups_.size());
  long next = 0;
  long earliest = static_cast<long>(clock_.cycle());
  long blocked_until = 0;
  std::deque<std::pair<uint64_t, long>> ec_queue;  // exit cycle, group
  std::deque<EcBeat> beats;
  uint64_t ec_ready = 0;
  const int ec_latency = 3;
  const uint64_t limit =
      args_.max_cycles ? args_.max_cycles : static_cast<uint64_t>(total) * 40 + byte_stream_.size() * 30 + 20000;
  Bits glen(glen_layout().total());

  while (byte_pos_ < byte_stream_.size() || word_pos_ < word_stream_.size()) {
    const uint64_t cycle = clock_.cycle();
    if (cycle > limit) {
      verdict_.error(cycle, "watchdog: " + std::to_string(word_stream_.size() - word_pos_) + " mux words and " +
                                std::to_string(byte_stream_.size() - byte_pos_) + " bytes missing");
      break;
    }
    drive_idle();
    clock_.settle();
    const bool stop = top_->rbuf_ife_stop;
    if (stop) ++stop_cycles_;
    if (stop && !stop_prev_) {
      ++stop_rises_;
      check_stop(cycle, false);
    }
    if (top_->rbuf_stat_underflow) {
      ++underflows_;
      check_stop(cycle, true);
    }
    stop_prev_ = stop;

    // GROUP SLOTS
    bool issue = next < total && !stop && static_cast<long>(cycle) >= earliest &&
                 static_cast<long>(cycle) >= blocked_until;
    const SliceData* slice = next < total ? &slices_[groups_[next].first] : nullptr;
    if (issue && groups_[next].second == 0 && slice->tags[0].frame_first && set_frame[slice->set] != slice->frame) {
      // rewrite a set once every byte of its previous frame has left
      issue = false;
      long bytes_before = 0;
      for (int s = 0; s < groups_[next].first; ++s) bytes_before = byte_slice_end_[s];
      if (static_cast<long>(byte_pos_) >= bytes_before && ec_queue.empty() && beats.empty()) {
        pack_cfg(cfg_bits_, slice->set, frames_[slice->frame].cfg, frames_[slice->frame].drv);
        to_port(top_->cfg_sets, cfg_bits_);
        set_frame[slice->set] = slice->frame;
        blocked_until = static_cast<long>(cycle) + kCfgSettleCycles;
      }
    }
    if (issue) {
      const Tag& tag = slice->tags[groups_[next].second];
      count_slot(cycle, groups_[next].first);
      hold_release(cycle, groups_[next].first, groups_[next].second);
      if (tag.group.slice_last) finished_ = groups_[next].first + 1;
      if (sc_.link == Link::FrameStart && tag.frame_first && slice->frame > 0) stall_left_ = kFrameStartStall;
      top_->pred_rbuf_slot_valid = 1;
      top_->pred_rbuf_slot_tag = pack_tag(tag);
      ec_queue.push_back({cycle + ec_latency, next});
      int spacing = tag.group.line_last ? tag.group.last_pix + 1 : udc::kGroupPix;
      if (static_cast<int>(rng_() % 100) < sc_.gap_percent)
        spacing += (rng_() % 8 == 0) ? 20 + static_cast<int>(rng_() % 40) : 1 + static_cast<int>(rng_() % 4);
      earliest = static_cast<long>(cycle) + spacing;
      ++next;
    }

    if (!issue) count_slot(cycle, -1);

    // CODER OUTPUT
    if (beats.empty() && !ec_queue.empty() && ec_queue.front().first <= cycle && ec_ready <= cycle) {
      const std::vector<EcBeat> list = ec_beats(ec_queue.front().second);
      beats.insert(beats.end(), list.begin(), list.end());
      ec_queue.pop_front();
    }
    if (!beats.empty()) {
      const EcBeat& beat = beats.front();
      uint8_t last = 0;
      Bits counts(udc::kNumSubstreams * 3);
      Bits words(udc::kNumSubstreams * 4 * udc::kMuxWordBits);
      for (int k = 0; k < udc::kNumSubstreams; ++k) {
        counts.set(3 * k, 3, beat.words[k].size());
        for (size_t w = 0; w < beat.words[k].size(); ++w)
          words.set((4 * k + static_cast<int>(w)) * udc::kMuxWordBits, udc::kMuxWordBits, beat.words[k][w]);
        if (beat.last[k]) last |= static_cast<uint8_t>(1u << k);
      }
      to_port(top_->ec_smux_count, counts);
      to_port(top_->ec_smux_words, words);
      top_->ec_smux_word_last = last;
      if (beat.len_valid) {
        if (beat.tag.group.slice_last) slice_closed();
        top_->ec_smux_len_valid = 1;
        glen.set(glen_layout(), "tag", pack_tag(beat.tag));
        for (int k = 0; k < udc::kNumSubstreams; ++k) glen.set(glen_layout(), "len", beat.len[k], k);
        to_port(top_->ec_smux_len, glen);
      }
      beats.pop_front();
      ec_ready = cycle + 1;
    }

    clock_.settle();
    check_offer(cycle);
    take_bytes(cycle);
    clock_.settle();
    check_words(cycle);
    clock_.edge();
    if (clock_.assertion_failed()) {
      verdict_.error(cycle, "assertion failed in a bound checker");
      break;
    }
    if (verdict_.failed() && !args_.verbose) break;
  }
  const std::string lead = count_lead_terms();
  verdict_.note(std::to_string(total) + " groups, " + std::to_string(word_stream_.size()) + " mux words (" +
                std::to_string(zero_words_) + " past a substream end), " + std::to_string(byte_stream_.size()) +
                " bytes, " + std::to_string(stop_cycles_) + " stop cycles in " + std::to_string(stop_rises_) + " stops (" +
                std::to_string(underflows_) + " underflows), " +
                std::to_string(stall_cycles_) + " link stalls, " + lead);
  return verdict_.finish();
}

}  // namespace

int main(int argc, char** argv) {
  return run_scenario_main<Vudc_mux_tb, MuxTest>(argc, argv, "smux", scenarios());
}
