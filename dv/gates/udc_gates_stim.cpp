#include <cstdint>
#include <cstdio>
#include <fstream>
#include <iostream>
#include <string>
#include <vector>

#include "udc_regs.h"
#include "udc_model.h"

namespace {

constexpr int kBeatPix = 4;
constexpr int kInSampleBits = 12;
constexpr int kInBeatBits = kBeatPix * udc::kNumComp * kInSampleBits;

// Four columns, so that every slice core codes a slice, at the narrowest width 12 bpp allows.
udc::Config frame_config() {
  udc::Config cfg;
  cfg.slice_width = 32;
  cfg.slice_height = 8;
  cfg.pic_width = 4 * cfg.slice_width;
  cfg.pic_height = 8;
  cfg.bpc = 8;
  cfg.bpp16 = 192;
  cfg.ich_en = true;
  cfg.bp_en = true;
  return cfg;
}

// Columns differ in content: gradient, noise, a repeating pattern for history and BP, flat.
udc::Picture frame_picture(const udc::Config& cfg) {
  udc::Picture pic;
  pic.resize(cfg.pic_width, cfg.pic_height);
  const int max = (1 << cfg.bpc) - 1;
  uint32_t state = 12345;
  for (int y = 0; y < cfg.pic_height; ++y) {
    for (int x = 0; x < cfg.pic_width; ++x) {
      const int column = x / cfg.slice_width;
      for (int c = 0; c < udc::kNumComp; ++c) {
        state = state * 1664525u + 1013904223u;
        int value = 0;
        switch (column) {
          case 0: value = (8 * x + 16 * y + 40 * c) & max; break;
          case 1: value = static_cast<int>(state >> 24) & max; break;
          case 2: value = ((x % 5) * 50 + (y % 2) * 20 + 30 * c) & max; break;
          default: value = 96 + 32 * c; break;
        }
        pic.at(x, y, c) = static_cast<uint16_t>(value);
      }
    }
  }
  return pic;
}

uint32_t pack_entries(const int* values, int count) {
  uint32_t word = 0;
  for (int i = 0; i < count; ++i) word |= static_cast<uint32_t>(values[i] & 0xff) << (8 * i);
  return word;
}

std::string beat_hex(const udc::Picture& pic, int x0, int y) {
  std::vector<int> bits(kInBeatBits, 0);
  for (int p = 0; p < kBeatPix; ++p)
    for (int c = 0; c < udc::kNumComp; ++c)
      for (int b = 0; b < kInSampleBits; ++b)
        bits[(p * udc::kNumComp + c) * kInSampleBits + b] = (pic.at(x0 + p, y, c) >> b) & 1;
  std::string text;
  for (int nibble = kInBeatBits / 4 - 1; nibble >= 0; --nibble) {
    const int value = bits[4 * nibble] | bits[4 * nibble + 1] << 1 | bits[4 * nibble + 2] << 2 | bits[4 * nibble + 3] << 3;
    text += "0123456789abcdef"[value];
  }
  return text;
}

}  // namespace

int main(int argc, char** argv) {
  if (argc != 3) {
    std::cerr << "usage: udc_gates_stim stimulus.txt expected.txt\n";
    return 1;
  }
  const udc::Config cfg = frame_config();
  udc::Derived drv;
  if (udc::derive(cfg, drv) != udc::Status::Ok) {
    std::cerr << "udc_gates_stim: the model rejects the frame configuration\n";
    return 2;
  }
  const udc::Picture pic = frame_picture(cfg);
  const udc::EncodeResult enc = udc::encode(cfg, pic);
  if (enc.status != udc::Status::Ok) {
    std::cerr << "udc_gates_stim: the model does not encode the frame\n";
    return 2;
  }

  // REGISTER WRITES
  std::ofstream stim(argv[1]);
  char line[128];
  auto write = [&](uint32_t addr, uint32_t data) {
    std::snprintf(line, sizeof line, "w %03x %08x\n", addr, data);
    stim << line;
  };
  auto read = [&](char op, uint32_t addr, uint32_t mask, uint32_t value) {
    std::snprintf(line, sizeof line, "%c %03x %08x %08x\n", op, addr, mask, value);
    stim << line;
  };
  read('r', UDC_ID_OFFSET, 0xffffffffu, UDC_ID_VALUE);
  write(UDC_IRQ_ENABLE_OFFSET, UDC_IRQ_FRAMING_MASK | UDC_IRQ_UNDERFLOW_MASK | UDC_IRQ_OVERFLOW_MASK |
                                   UDC_IRQ_CFG_ERROR_MASK);
  write(UDC_CTRL_OFFSET, (cfg.enable ? UDC_CTRL_ENABLE_MASK : 0) | (cfg.ich_en ? UDC_CTRL_ICH_EN_MASK : 0) |
                             (cfg.bp_en ? UDC_CTRL_BP_EN_MASK : 0));
  write(UDC_PIC_SIZE_OFFSET, static_cast<uint32_t>(cfg.pic_width) << UDC_PIC_SIZE_PIC_WIDTH_SHIFT |
                                 static_cast<uint32_t>(cfg.pic_height) << UDC_PIC_SIZE_PIC_HEIGHT_SHIFT);
  write(UDC_SLICE_SIZE_OFFSET, static_cast<uint32_t>(cfg.slice_width) << UDC_SLICE_SIZE_SLICE_WIDTH_SHIFT |
                                   static_cast<uint32_t>(cfg.slice_height) << UDC_SLICE_SIZE_SLICE_HEIGHT_SHIFT);
  write(UDC_FORMAT_OFFSET, static_cast<uint32_t>(cfg.bpc) << UDC_FORMAT_BPC_SHIFT |
                               static_cast<uint32_t>(cfg.chroma) << UDC_FORMAT_CHROMA_SHIFT |
                               (cfg.ycbcr ? UDC_FORMAT_YCBCR_MASK : 0));
  write(UDC_RATE_OFFSET, static_cast<uint32_t>(cfg.bpp16) << UDC_RATE_BPP16_SHIFT |
                             static_cast<uint32_t>(cfg.gap) << UDC_RATE_GAP_SHIFT);
  write(UDC_RC_CTRL_OFFSET, static_cast<uint32_t>(cfg.flat_qp) << UDC_RC_CTRL_FLAT_QP_SHIFT |
                                (static_cast<uint32_t>(cfg.first_line_offset) & 0x1f) << UDC_RC_CTRL_FIRST_LINE_OFFSET_SHIFT |
                                static_cast<uint32_t>(cfg.flat_threshold) << UDC_RC_CTRL_FLAT_THRESHOLD_SHIFT);
  for (uint32_t reg = 0; reg < UDC_QP_TABLE_REGS; ++reg)
    write(UDC_QP_TABLE_OFFSET(reg), pack_entries(&cfg.qp_table[4 * reg], 4));
  for (uint32_t reg = 0; reg < UDC_THRESH_REGS; ++reg) {
    const int count = reg + 1 < UDC_THRESH_REGS ? 4 : udc::kNumThresholds - 4 * (UDC_THRESH_REGS - 1);
    write(UDC_THRESH_OFFSET(reg), pack_entries(&cfg.thresh_frac[4 * reg], count));
  }

  // COMMIT AND DERIVED REGISTERS
  write(UDC_COMMIT_OFFSET, UDC_COMMIT_COMMIT_MASK);
  read('p', UDC_STATUS_OFFSET, UDC_STATUS_CFG_STATE_MASK | UDC_STATUS_READY_MASK,
       UDC_CFG_STATE_VALID << UDC_STATUS_CFG_STATE_SHIFT | UDC_STATUS_READY_MASK);
  const udc::DerivedRegs regs = udc::derived_registers(drv);
  const std::pair<uint32_t, uint32_t> derived[] = {
      {UDC_DRV_CHUNK_OFFSET, regs.chunk}, {UDC_DRV_RATE_OFFSET, regs.rate},
      {UDC_DRV_DELAY_OFFSET, regs.delay}, {UDC_DRV_MUX_OFFSET, regs.mux},
      {UDC_DRV_LATENCY_OFFSET, regs.latency}, {UDC_DRV_BUFFER_OFFSET, regs.buffer},
      {UDC_DRV_LAG_OFFSET, regs.lag}, {UDC_DRV_DEAL_OFFSET, regs.deal},
      {UDC_DRV_SLICE_OFFSET, regs.slice}};
  for (const auto& reg : derived) read('r', reg.first, 0xffffffffu, reg.second);

  // PIXEL BEATS
  for (int y = 0; y < cfg.pic_height; ++y)
    for (int x = 0; x < cfg.pic_width; x += kBeatPix)
      stim << "b " << beat_hex(pic, x, y) << ' ' << (x == 0 && y == 0) << ' ' << (x + kBeatPix == cfg.pic_width)
           << '\n';

  // EXPECTED OUTPUT BEATS
  std::ofstream expect(argv[2]);
  for (const udc::Beat& beat : udc::to_beats(enc.stream, enc.packets)) {
    std::snprintf(line, sizeof line, "%016llx %02x %d %d\n", static_cast<unsigned long long>(beat.data), beat.keep,
                  beat.last, beat.user);
    expect << line;
  }
  if (!stim || !expect) {
    std::cerr << "udc_gates_stim: cannot write the output files\n";
    return 1;
  }
  std::cout << "gates: frame " << cfg.pic_width << "x" << cfg.pic_height << ", " << enc.stream.size()
            << " bytes expected, D " << drv.D << "\n";
  return 0;
}
