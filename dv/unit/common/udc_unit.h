#pragma once

#include <array>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <memory>
#include <random>
#include <stdexcept>
#include <string>
#include <vector>

#include "udc_model.h"
#include "verilated.h"

namespace udc_unit {

// PACKED STRUCT LAYOUTS
// Field widths of udc_pkg, first field at the most significant end. The testbench
// tops report $bits of every type, and check_width() stops the run on a difference.
constexpr int kTagBits = 27;
constexpr int kSampleBits = 13;
constexpr int kPixelBits = 3 * kSampleBits;
constexpr int kResidualBits = 14;

struct Field {
  const char* name;
  int width;
  int count;  // elements of a packed array, element count - 1 at the top
};

class Layout {
 public:
  explicit Layout(std::vector<Field> fields) : fields_(std::move(fields)) {
    int lsb = 0;
    lsb_.resize(fields_.size());
    for (size_t i = fields_.size(); i-- > 0;) {
      lsb_[i] = lsb;
      lsb += fields_[i].width * fields_[i].count;
    }
    total_ = lsb;
  }
  int total() const { return total_; }
  int lsb(const std::string& name, int index = 0) const {
    for (size_t i = 0; i < fields_.size(); ++i) {
      if (name != fields_[i].name) continue;
      if (index < 0 || index >= fields_[i].count) throw std::out_of_range("layout index of " + name);
      return lsb_[i] + index * fields_[i].width;
    }
    throw std::out_of_range("layout has no field " + name);
  }
  int width(const std::string& name) const {
    for (const Field& f : fields_)
      if (name == f.name) return f.width;
    throw std::out_of_range("layout has no field " + name);
  }

 private:
  std::vector<Field> fields_;
  std::vector<int> lsb_;
  int total_ = 0;
};

const Layout& cfg_layout();
const Layout& tag_layout();
const Layout& cgroup_layout();
const Layout& glen_layout();

// BIT VECTORS
class Bits {
 public:
  explicit Bits(int width = 0) : width_(width), words_((width + 31) / 32 + 1, 0u) {}
  int width() const { return width_; }
  void set(int lsb, int width, uint64_t value) {
    for (int b = 0; b < width; ++b) {
      const int pos = lsb + b;
      const uint32_t mask = 1u << (pos % 32);
      if ((value >> b) & 1u)
        words_[pos / 32] |= mask;
      else
        words_[pos / 32] &= ~mask;
    }
  }
  uint64_t get(int lsb, int width) const {
    uint64_t value = 0;
    for (int b = 0; b < width; ++b)
      if ((words_[(lsb + b) / 32] >> ((lsb + b) % 32)) & 1u) value |= uint64_t{1} << b;
    return value;
  }
  void set(const Layout& layout, const std::string& name, uint64_t value, int index = 0, int base = 0) {
    set(base + layout.lsb(name, index), layout.width(name), value);
  }
  uint64_t get(const Layout& layout, const std::string& name, int index = 0, int base = 0) const {
    return get(base + layout.lsb(name, index), layout.width(name));
  }
  uint32_t word(int i) const { return words_[i]; }
  void set_word(int i, uint32_t v) { words_[i] = v; }

 private:
  int width_;
  std::vector<uint32_t> words_;
};

// Port copies for every Verilator port type
template <std::size_t N>
void to_port(VlWide<N>& port, const Bits& bits) {
  for (std::size_t i = 0; i < N; ++i) port[i] = bits.word(static_cast<int>(i));
}
template <typename T>
void to_port(T& port, const Bits& bits) {
  port = static_cast<T>(bits.get(0, static_cast<int>(8 * sizeof(T))));
}
template <std::size_t N>
Bits from_port(const VlWide<N>& port) {
  Bits bits(static_cast<int>(32 * N));
  for (std::size_t i = 0; i < N; ++i) bits.set_word(static_cast<int>(i), port[i]);
  return bits;
}
template <typename T>
Bits from_port(const T& port) {
  Bits bits(64);
  bits.set(0, 64, static_cast<uint64_t>(port));
  return bits;
}

void check_width(const char* type, int layout_bits, int rtl_bits);

// CONFIGURATION SETS AND TAGS
constexpr int kCfgSets = 2;

// A set changes at the port in the cycle the testbench writes it, and no group of
// it is issued earlier than CfgSettleCycles later.
constexpr int kCfgSettleCycles = 4;

void pack_cfg(Bits& sets, int set, const udc::Config& cfg, const udc::Derived& drv);

struct Tag {
  int set_id = 0;
  bool frame_first = false;
  bool frame_last = false;
  udc::GroupTag group;
};

uint32_t pack_tag(const Tag& tag);
Tag unpack_tag(uint64_t bits);
std::string tag_text(const Tag& tag);

// PORT PACKING
// Pixel p of a group or window port at p x kPixelBits, component 0 lowest.
template <size_t N>
void pack_pixels(Bits& bits, const std::array<udc::Pixel, N>& pixels) {
  for (size_t p = 0; p < N; ++p)
    for (int c = 0; c < udc::kNumComp; ++c)
      bits.set(static_cast<int>(p) * kPixelBits + c * kSampleBits, kSampleBits, pixels[p][static_cast<size_t>(c)]);
}

// A udc_sgroup_t: the tag above the three pixels
void pack_group(Bits& bits, const Tag& tag, const std::array<udc::Pixel, udc::kGroupPix>& pixels);

// Cycles from a group to the next under the front end's cadence: three inside a
// line, the real pixels at a line end (shortest in short_percent of line changes),
// and extra idle cycles before gap_percent of groups.
int group_spacing(const udc::GroupTag& tag, int short_percent, int gap_percent, std::mt19937_64& rng);

// Tags of slice `slice_row` of a frame, in group order
std::vector<Tag> slice_tags(const udc::Derived& drv, const udc::SlicePlan& plan, int set_id, int slice_row,
                            int slice_rows);

// PICTURES
enum class Content { Natural, Noise, Flat, Edges, Extremes, Periodic };
Content content_from_name(const std::string& name);
udc::Picture make_picture(const udc::Config& cfg, Content kind, std::mt19937_64& rng);

// CONFIGURATIONS
udc::Config make_config(int slice_width, int bpc, int bpp16, bool ycbcr, int slice_height = 8, int rows = 2);
udc::Config with_columns(udc::Config cfg, int columns);  // the unit sees column 0
udc::Config with_chroma(udc::Config cfg, int chroma);    // 4:2:2 and 4:2:0 code YCbCr
udc::Derived derive_or_die(const udc::Config& cfg, const char* what,
                           const udc::ImplSupports& impl = udc::ImplSupports{});

// VERDICT
// Keeps the first mismatch and counts the rest.
class Verdict {
 public:
  explicit Verdict(std::string name) : name_(std::move(name)) {}
  void mismatch(uint64_t cycle, long index, const std::string& field, long long got, long long expected,
                const char* item = "group");
  void error(uint64_t cycle, const std::string& what);
  void count_check() { ++checks_; }
  void note(const std::string& text) { note_ = text; }
  bool failed() const { return failures_ > 0; }
  long checks() const { return checks_; }
  int finish();  // prints the verdict line, returns the exit code

 private:
  std::string name_;
  std::string first_;
  std::string note_;
  long failures_ = 0;
  long checks_ = 0;
};

// COMMAND LINE
struct Args {
  std::string scenario;
  uint64_t seed = 1;
  uint64_t max_cycles = 0;
  bool list = false;
  bool verbose = false;
};

Args parse_args(int argc, char** argv);

// CLOCK
// Inputs are set, the model settles, outputs are sampled, then the rising edge.
template <typename Top>
class Clock {
 public:
  Clock(VerilatedContext* ctx, Top* top) : ctx_(ctx), top_(top) {}
  void settle() {
    top_->clk = 0;
    top_->eval();
  }
  void edge() {
    ctx_->timeInc(1);
    top_->clk = 1;
    top_->eval();
    ctx_->timeInc(1);
    top_->clk = 0;
    top_->eval();
    ++cycle_;
  }
  uint64_t cycle() const { return cycle_; }
  bool assertion_failed() const { return ctx_->gotError(); }

 private:
  VerilatedContext* ctx_;
  Top* top_;
  uint64_t cycle_ = 0;
};

std::unique_ptr<VerilatedContext> make_context(int argc, char** argv, uint64_t seed);

// MAIN
// Lists the scenarios or runs the one named on the command line on a new model of Top.
template <typename Top, typename Test, typename Scenario>
int run_scenario_main(int argc, char** argv, const char* unit, const std::vector<Scenario>& list) {
  const Args args = parse_args(argc, argv);
  if (args.list) {
    for (const Scenario& sc : list) std::printf("%s\n", sc.name.c_str());
    return 0;
  }
  for (const Scenario& sc : list) {
    if (sc.name != args.scenario) continue;
    auto ctx = make_context(argc, argv, args.seed);
    auto top = std::make_unique<Top>(ctx.get());
    Test test(sc, args, top.get(), ctx.get());
    int code;
    try {
      code = test.run();
    } catch (const std::exception& e) {
      std::printf("FAIL %s/%s: %s\n", unit, sc.name.c_str(), e.what());
      code = 1;
    }
    top->final();
    return code;
  }
  std::fprintf(stderr, "unknown scenario %s\n", args.scenario.c_str());
  return 2;
}

}  // namespace udc_unit
