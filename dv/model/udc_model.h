#pragma once

#include <array>
#include <cstddef>
#include <cstdint>
#include <string>
#include <vector>

namespace udc {

// SPECIFICATION CONSTANTS
constexpr int kNumComp = 3;
constexpr int kGroupPix = 3;
constexpr int kNumSubstreams = 3;
constexpr int kMuxWordBits = 16;         // W
constexpr int kMinUnitBits = 5;          // Lmin
constexpr int kMinSubUnitBits = 10;      // subsampled chroma unit
constexpr int kHistoryEntries = 32;
constexpr int kHistoryLag = 4;
constexpr int kHistoryHistEntries = 25;  // history indices off the first line
constexpr int kIchIndexBits = 5;
constexpr int kAboveWindow = 7;          // above(i - 2) .. above(i + 4)
constexpr int kAboveOffset = 2;
constexpr int kBpMinVector = 3;
constexpr int kBpMaxVector = 32;
constexpr int kBpVectorBits = 5;
constexpr int kBpReservedCode = 30;      // codes 30 and 31
constexpr int kBpNewModeBits = 12;       // flag, BP code, vector and prefix bit of a new vector
constexpr int kBpRunModeBits = 7;        // flag, repeat code and prefix bit of a running vector
constexpr int kBpMapModeBits = 2;        // flag and mode bit of MAP
constexpr int kBpRunMargin = 2;          // bits a running vector may lose to MAP
constexpr int kBpMinQp = 6;              // lowest QP of a BP group at every depth
constexpr int kQpTableEntries = 16;
constexpr int kNumThresholds = 15;
constexpr int kQpLag = 3;
constexpr int kCreditMax = 4;  // slice-start rate credit, groups
constexpr int kHeaderBytes = 64;
constexpr int kBeatBytes = 8;
constexpr int kPipeCycles = 56;          // Cpipe
constexpr int kRbufBits = 32768;         // Rphys
constexpr int kDealMargin = 8;
constexpr int kMaxSliceCols = 4;
constexpr int kMinSliceWidth = 16;
constexpr int kMaxSliceWidth = 1024;
constexpr int kSliceWidthStep = 4;
constexpr int kMinSliceHeight = 8;
constexpr int kMaxSliceHeight = 64;
constexpr int kMinBpp16 = 96;
constexpr int kMaxBpp16 = 192;
constexpr int kQpMaxLimit = 22;
constexpr int kNumQp = kQpMaxLimit + 1;
constexpr int kFlatUnitBits = 8;         // flat_threshold is in 8-bit units
constexpr int kThreshFracShift = 8;
constexpr int kHeaderVersion = 1;
constexpr uint8_t kHeaderMagic[4] = {0x55, 0x44, 0x43, 0x45};

enum Chroma : int { kChroma444 = 0, kChroma422 = 1, kChroma420 = 2, kChromaReserved = 3 };

enum class Mode : int { Map = 0, Bp = 1, Mid = 2, Ich = 3 };

enum class Status : int {
  Ok = 0,
  SliceWidth = 1,
  PicWidth = 2,
  SliceHeight = 3,
  PicHeight = 4,
  Bpc = 5,
  Format = 6,
  Bpp = 7,
  ForcedSize = 8,
  Latency = 9,
  RateBuffer = 10,
  Unsupported = 11
};

const char* status_name(Status status);
const char* mode_name(Mode mode);

using Pixel = std::array<int, kNumComp>;

// CONFIGURATION
// Programmed fields at the register map's reset values, except the enable, which is set
// here because every run enables the block.
struct Config {
  bool enable = true;
  bool ich_en = false;
  bool bp_en = false;
  int pic_width = 1024;
  int pic_height = 64;
  int slice_width = 256;
  int slice_height = 16;
  int bpc = 10;
  int chroma = kChroma444;
  bool ycbcr = false;
  int bpp16 = 128;
  int gap = 0;
  int flat_qp = 2;
  int first_line_offset = 4;  // signed
  int flat_threshold = 2;
  std::array<int, kQpTableEntries> qp_table = {0, 1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 10, 12, 13, 14, 16};
  std::array<int, kNumThresholds> thresh_frac = {16,  32,  48,  64,  80,  96,  112, 128,
                                                 144, 160, 176, 192, 208, 224, 240};
};

// Formats and tools a unit bench supports. Code 11 is reserved, so a
// derivation raises it only for a bench that clears one of these.
struct ImplSupports {
  bool chroma444 = true;
  bool chroma422 = true;
  bool chroma420 = true;
  bool ich = true;
  bool bp = true;
  static ImplSupports all() { return ImplSupports{true, true, true, true, true}; }
};

// Alternative readings of open codec points; each changes bits or a status code.
struct Readings {
  bool bp_vector_before_prefix = true;  // 10 11x, vector, prefix (else prefix, vector)
  bool s_min_actual_groups = true;      // Smin over group types the picture has (else format worst case)
  bool sadmap_group_left = true;        // SADmap uses x(i2 - 1) for all three pixels
  bool slice_budget_check = true;       // code 8 also when SB - X < sum of Smax(QPmax, n) of a slice
};

struct Derived {
  Status status = Status::Ok;
  int m = 0;
  int G = 0;
  int Gc = 0;
  int chunk_size = 0;
  int B = 0;
  int rq = 0;
  int rr = 0;
  int Ns = 0;
  int SB = 0;
  int qp_max = 0;
  int A = 0;
  int max_se = 0;
  int X = 0;
  int M = 0;
  int Xs = 0;
  int s_min = 0;
  int slice_min = 0;       // Ns x Smin (one column) or G x Smin, the budget test of code 8
  int dlim = 0;
  int Dmax = 0;
  int Drb = 0;
  int J = 0;  // slice-start rate credit in groups
  int K = 0;
  int BS = 0;
  std::array<int, kNumThresholds> T{};
  int D = 0;
  int Bint = 0;
  int lag = 0;
  int group_rate_max = 0;  // ceil(B / G)
  bool ich_on = false;     // ICH in use (enabled and 4:4:4)
  bool bp_on = false;      // BP in use (enabled and 4:4:4)
  Readings read;
};

// Full derivation with validation
Status derive(const Config& cfg, Derived& drv, const ImplSupports& impl = ImplSupports{},
              const Readings& read = Readings{});

// Derivation with a given Drb (decoder side, gap unknown); codes 1 to 10.
Status derive_with_drb(const Config& cfg, int drb, int credit, Derived& drv, const Readings& read = Readings{});

// Read values of the derived registers and the STATUS code field
struct DerivedRegs {
  uint32_t status_code = 0;  // STATUS[11:8]
  uint32_t chunk = 0;        // DRV_CHUNK
  uint32_t rate = 0;         // DRV_RATE
  uint32_t delay = 0;        // DRV_DELAY
  uint32_t mux = 0;          // DRV_MUX
  uint32_t latency = 0;      // DRV_LATENCY
  uint32_t buffer = 0;       // DRV_BUFFER
  uint32_t lag = 0;          // DRV_LAG
  uint32_t deal = 0;         // DRV_DEAL
  uint32_t slice = 0;        // DRV_SLICE
};

DerivedRegs derived_registers(const Derived& drv);

// D for a given Drb and gap
int latency_for(const Derived& drv, int drb, int gap);
// slice-start credit J from Drb0 = Drb + J, taken only from the slack above the smallest valid K
int credit_for(const Derived& drv, int drb0);

// FORMAT
struct Format {
  int bpc = 8;
  int chroma = kChroma444;
  bool rgb = true;
  std::array<int, kNumComp> cbd{};
  unsigned active_mask = 7;  // active substreams
};

Format make_format(const Config& cfg);
int quant_shift(const Format& fmt, int c, int qp);  // s(c)
int mid_width(const Format& fmt, int c, int qp);    // mw(c)
int error_bound(const Format& fmt, int c, int qp);  // eb(c)
int midpoint(const Format& fmt, int c);
int residual_size(int q);                           // rs(q)
std::array<int, 3> rgb_error_bound(const Format& fmt, int qp);  // eR, eG, eB

Pixel rgb_to_coded(const Pixel& rgb, int bpc);
Pixel coded_to_rgb(const Pixel& coded, int bpc);

// GROUP LAYOUT
// Units are indexed by component: 0 luma, 1 Co/Cb, 2 Cg/Cr.
struct UnitPlace {
  bool present = false;
  int ss = 0;        // substream
  int start = 0;     // first sample position in its line
  int real = 0;      // real samples of the unit
  int line_len = 0;  // samples of the component in a line
  int len_min = 0;   // padded minimum length
};

struct GroupLayout {
  std::array<UnitPlace, kNumComp> unit{};
  int real_pix = kGroupPix;
};

struct LineCarry {
  bool cb = true;
  bool cr = true;
};

LineCarry line_carry(const Config& cfg, int pic_line);
GroupLayout group_layout(const Format& fmt, const Derived& drv, int slice_width, int k, LineCarry carry);
int smax(const Format& fmt, const GroupLayout& layout, int qp);  // midpoint size, padding included

struct SlicePlan {
  int row = 0;
  int G = 0;
  int Ns = 0;
  std::vector<LineCarry> carry;           // per line
  std::vector<std::array<int, kNumComp>> above_line;  // per line: line above per component, -1 none
  std::vector<GroupLayout> layout;        // per group
  std::vector<int> r;                     // r(n)
  std::vector<int> R;                     // R(n)
  std::vector<int> Z;                     // Z(n)
  std::vector<int> cap;                   // cap(n)
};

SlicePlan make_slice_plan(const Config& cfg, const Derived& drv, int row);

// GROUP TAG
struct GroupTag {
  int col = 0;
  int row = 0;
  int line = 0;
  int group = 0;
  int n = 0;
  bool slice_first = false;
  bool slice_last = false;
  bool line_first = false;
  bool line_last = false;
  bool first_line = false;
  int chroma_lines = 3;  // bit 0 Cb, bit 1 Cr
  int last_pix = 2;      // real pixels minus one
};

// ICH HISTORY
struct History {
  std::array<Pixel, kHistoryEntries> colour{};
  std::array<bool, kHistoryEntries> valid{};
};

void history_update(History& hist, const Pixel& colour);

// STAGE: GROUP LOOP
struct UnitIn {
  bool present = false;
  int ss = 0;
  int len_min = kMinUnitBits;
  int pos = 0;                              // first sample position in its line
  std::array<int, kGroupPix> src{};         // padded source samples
  int real = kGroupPix;
  bool has_above = false;                   // not a first line for the component
  std::array<int, kAboveWindow> above{};    // above(start - 2 + d), clamped to the line
  int left = 0;                             // a(c)
  int ps = 0;                               // ps(c) before the group, also when absent
};

struct BpChoice {
  bool use = false;
  int vector = 0;
  bool repeat = false;
};

struct GroupIn {
  int qp = 0;
  bool flat = false;
  std::array<UnitIn, kNumComp> unit{};
  bool first_line = false;                      // line 0 of the slice
  bool ich_on = false;
  const History* history = nullptr;             // H(n - 4), null when empty
  BpChoice bp;                                  // from bp_decide
  std::array<Pixel, kBpMaxVector> bp_left{};    // rec(i - 32) .. rec(i - 1)
};

struct GroupOut {
  Mode mode = Mode::Mid;
  BpChoice bp;                                          // as coded
  std::array<std::array<int, kGroupPix>, kNumComp> q{}; // [c][j] residual (P) or sample (midpoint)
  std::array<int, kNumComp> rsize{};                     // P-mode units only
  std::array<int, kNumComp> width{};
  std::array<int, kNumComp> prefix{};
  std::array<int, kGroupPix> ich_index{};
  std::array<int, kNumSubstreams> ss_len{};             // padded, stuffing excluded
  int size = 0;                                         // S(n)
  std::array<std::array<int, kGroupPix>, kNumComp> rec{};
  std::array<int, kNumComp> ps{};                       // ps(c) after the group
  int size_p = 0;
  int size_mid = 0;
  int size_ich = 0;
  bool p_allowed = false;
  bool ich_hit = false;
};

struct IchCandidate {
  bool hit = false;
  std::array<int, kGroupPix> index{};
  std::array<Pixel, kGroupPix> colour{};
};

bool flatness(const Format& fmt, int flat_threshold, const GroupIn& in);
IchCandidate ich_search(const Format& fmt, const GroupIn& in);
bool ich_lookup(const GroupIn& in, int index, Pixel& colour);
GroupOut code_group(const Format& fmt, const GroupIn& in);

// Bits of one group per substream (one 0/1 entry a bit), stuffing included
using GroupBits = std::array<std::vector<uint8_t>, kNumSubstreams>;
GroupBits group_bits(const Format& fmt, const GroupIn& in, const GroupOut& out, int stuff,
                     const Readings& read = Readings{});

// STAGE: BLOCK PREDICTION DECISION
struct BpIn {
  int k = 0;
  bool first_line = false;
  int last_vector = 0;                                       // 0 when no BP group yet in the line
  std::array<Pixel, kBpMaxVector + kGroupPix> src{};         // source at i2 - 32 .. i2 + 2
  std::array<Pixel, kGroupPix + 1> above{};                  // rec above at i2 - 1 .. i2 + 2, clamped
  Pixel mid{};
  int qp = 0;                                                // QP of group n - 2
  Format fmt;                                                // steps of that QP
};

// Outcome of the previous decision of the line, cleared at the line start
struct BpState {
  bool won = false;  // group n - 3 won
  int vector = 0;    // its best vector, when it won
  bool on = false;   // group n - 1 uses BP
};

// Estimated bits of group n - 2 from its largest difference per component
int bp_estimate(const Format& fmt, int qp, const std::array<int, kNumComp>& largest, int mode_bits,
                bool block);
BpChoice bp_decide(const BpIn& in, BpState& state, const Readings& read = Readings{});

// STAGE: RATE CONTROLLER
struct RcDetail {
  int F_prev = 0;
  int idx = 0;
  int q1 = 0;
  int q2 = 0;
  int q3 = 0;
  int Y = 0;
};

class RateController {
 public:
  RateController(const Config& cfg, const Derived& drv, const SlicePlan& plan);
  int request_qp(int n, bool flat, RcDetail* detail = nullptr);  // QP(n), in group order
  int request_qp(const GroupTag& tag, bool flat, RcDetail* detail = nullptr);
  int report_size(int n, int size);                              // stuff(n), in group order
  int C(int n) const;
  int cap(int n) const;
  int R(int n) const;
  int F(int n) const;
  int qp(int n) const;
  int smax_of(int n, int qp) const;

 private:
  const Config& cfg_;
  const Derived& drv_;
  const SlicePlan& plan_;
  Format fmt_;
  std::vector<int> qp_;
  std::vector<int> c_;
};

// STAGE: MUX REQUEST RULE
class MuxRequester {
 public:
  MuxRequester(unsigned active_mask, int max_se);
  std::vector<int> start();                                           // words before group 0
  std::vector<int> after_group(const std::array<int, kNumSubstreams>& len, bool last_group);
  const std::array<int, kNumSubstreams>& fill() const { return fill_; }
  bool underflow() const { return underflow_; }

 private:
  std::vector<int> top_up();
  unsigned active_;
  int max_se_;
  std::array<int, kNumSubstreams> fill_{};
  bool underflow_ = false;
};

struct MuxWord {
  int ss = 0;
  int index = 0;  // word of its substream
  int step = -1;  // request step: -1 before group 0, else the group after which it is taken
};

std::vector<MuxWord> mux_order(unsigned active_mask, int max_se,
                               const std::vector<std::array<int, kNumSubstreams>>& group_len);

// PICTURES
// Packed samples (y * width + x) * 3 + c, component 0 R/Y, 1 G/Cb, 2 B/Cr.
struct Picture {
  int width = 0;
  int height = 0;
  std::vector<uint16_t> sample;
  void resize(int w, int h);
  uint16_t& at(int x, int y, int c) { return sample[(static_cast<size_t>(y) * width + x) * kNumComp + c]; }
  uint16_t at(int x, int y, int c) const {
    return sample[(static_cast<size_t>(y) * width + x) * kNumComp + c];
  }
};

// Coded space: plane 0 width x height, planes 1 and 2 chroma_width x height.
struct CodedPicture {
  int width = 0;
  int height = 0;
  int chroma_width = 0;
  std::array<std::vector<int>, kNumComp> plane;
  std::vector<uint8_t> carried;  // [y * 3 + c]
  void resize(int w, int h, int cw);
  int& at(int pos, int y, int c) { return plane[c][static_cast<size_t>(y) * (c ? chroma_width : width) + pos]; }
  int at(int pos, int y, int c) const {
    return plane[c][static_cast<size_t>(y) * (c ? chroma_width : width) + pos];
  }
};

CodedPicture to_coded(const Config& cfg, const Picture& pic);
Picture to_output(const Config& cfg, const CodedPicture& coded);
Picture pad_from(const Config& cfg, const Picture& pic, int line, int x);  // framing error padding

// TRACES
struct GroupTrace {
  GroupTag tag;
  int qp = 0;
  bool flat = false;
  Mode mode = Mode::Mid;
  BpChoice bp;
  bool bp_gated = false;                      // BP chosen, coded without it below QPbp (encoder only)
  std::array<bool, kNumComp> present{};
  std::array<int, kNumComp> real{};          // real samples of each unit
  std::array<int, kNumComp> rsize{};
  std::array<int, kNumComp> width{};
  std::array<int, kNumComp> prefix{};
  std::array<int, kGroupPix> ich_index{};
  std::array<std::array<int, kGroupPix>, kNumComp> q{};  // residuals (P) or samples (midpoint)
  std::array<int, kNumSubstreams> ss_len{};  // stuffing included
  int size = 0;
  int stuff = 0;
  int C = 0;
  int cap = 0;
  int R = 0;
  int R_K = 0;
  int F = 0;
  RcDetail rc;                                // table index and QP before the guard
  std::array<std::array<int, kGroupPix>, kNumComp> rec{};
  std::array<std::array<int, kGroupPix>, kNumComp> src{};  // encoder only
  long end_bit = 0;   // stream bits up to the end of the last mux word holding the group
  int due_slot = 0;   // first slot that makes every such bit due
};

struct SliceResult {
  int col = 0;
  int row = 0;
  std::vector<uint8_t> bytes;               // SB / 8
  std::vector<GroupTrace> groups;
  std::vector<MuxWord> words;
  std::array<long, kNumSubstreams> ss_bits{};
  int late_words = 0;                        // words not complete M groups after their step
  int fill_errors = 0;                       // non-zero padding, stuffing or fill bits (decoder)
};

struct Packet {
  size_t offset = 0;
  size_t length = 0;
};

struct Beat {
  uint64_t data = 0;
  uint8_t keep = 0;
  bool last = false;
  bool user = false;
};

std::vector<Beat> to_beats(const std::vector<uint8_t>& stream, const std::vector<Packet>& packets);

// HEADER
std::array<uint8_t, kHeaderBytes> make_header(const Config& cfg, const Derived& drv);

struct HeaderFields {
  Config cfg;
  int chunk_size = 0;
  int Drb = 0;
  int J = 0;
  int K = 0;
  int M = 0;
};

bool parse_header(const uint8_t* data, size_t size, HeaderFields& fields, std::string& error);

// ENCODER
struct EncodeResult {
  Status status = Status::Ok;
  Derived drv;
  std::vector<uint8_t> stream;
  std::vector<Packet> packets;               // header first
  std::vector<SliceResult> slices;           // row * m + col
  CodedPicture src_coded;
  CodedPicture coded;                        // reconstruction, coded space
  Picture out;                               // reconstruction, output colour space
  std::array<long, kNumQp> qp_hist{};
  long frame_bits = 0;                       // group bits, stuffing excluded
  long frame_stuff = 0;
};

EncodeResult encode(const Config& cfg, const Picture& pic, const ImplSupports& impl = ImplSupports{},
                    const Readings& read = Readings{});

// DECODER
struct DecodeOptions {
  Readings read;
  int gap = -1;  // programmed gap when known, to check Drb exactly
};

struct DecodeResult {
  bool ok = false;
  std::string error;
  Config cfg;
  Derived drv;
  CodedPicture coded;
  Picture out;
  std::vector<SliceResult> slices;
  size_t consumed = 0;
};

DecodeResult decode(const uint8_t* data, size_t size, const DecodeOptions& opt = DecodeOptions{});

// RUN CHECKS
struct CheckReport {
  long checks = 0;
  long failures = 0;
  std::vector<std::string> messages;  // first failures
  void fail(const std::string& msg);
};

CheckReport check_encode(const Config& cfg, const EncodeResult& enc, const Picture& src);
CheckReport compare_decode(const EncodeResult& enc, const DecodeResult& dec);

void write_trace_csv(const std::string& path, const std::vector<SliceResult>& slices, bool with_source = false);
std::string derived_text(const Config& cfg, const Derived& drv);

}  // namespace udc
