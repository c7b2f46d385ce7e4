#include <algorithm>
#include <climits>
#include <cstdio>
#include <functional>
#include <map>
#include <random>
#include <sstream>
#include <stdexcept>

#include "udc_tb_check.h"
#include "udc_tb_env.h"
#include "udc_tb_run.h"

namespace udc_tb {

namespace {

constexpr int kResetCycles = 8;
constexpr long kDrainLimit = 400000;
constexpr long kTail = 2000;

// RESET VALUES AND FIELD MASKS
struct RegInfo {
  uint32_t addr;
  const char* name;
  enum Access { RO, RW, WO, W1C } access;
  uint32_t reset;
  uint32_t mask;  // writable or defined bits
};

std::vector<RegInfo> register_map() {
  std::vector<RegInfo> m = {
      {kRegId, "ID", RegInfo::RO, 0x55444345u, 0xffffffffu},
      {kRegVersion, "VERSION", RegInfo::RO, 0x00010000u, 0xffffffffu},
      {kRegCtrl, "CTRL", RegInfo::RW, 0, 0x7u},
      {kRegCommit, "COMMIT", RegInfo::WO, 0, 0x1u},
      {kRegStatus, "STATUS", RegInfo::RO, 0, 0x00070f03u},
      {kRegIrqStatus, "IRQ_STATUS", RegInfo::W1C, 0, 0x3fu},
      {kRegIrqEnable, "IRQ_ENABLE", RegInfo::RW, 0, 0x3fu},
      {kRegPicSize, "PIC_SIZE", RegInfo::RW, 0x00400400u, 0xffff1fffu},
      {kRegSliceSize, "SLICE_SIZE", RegInfo::RW, 0x00100100u, 0x007f07ffu},
      {kRegFormat, "FORMAT", RegInfo::RW, 0x0000000au, 0x0000013fu},
      {kRegRate, "RATE", RegInfo::RW, 0x00000080u, 0xffff00ffu},
      {kRegRcCtrl, "RC_CTRL", RegInfo::RW, 0x00020402u, 0x00ff1f1fu},
      {kRegQpTable0 + 0, "QP_TABLE0", RegInfo::RW, 0x03020100u, 0x1f1f1f1fu},
      {kRegQpTable0 + 4, "QP_TABLE1", RegInfo::RW, 0x07060504u, 0x1f1f1f1fu},
      {kRegQpTable0 + 8, "QP_TABLE2", RegInfo::RW, 0x0a0a0908u, 0x1f1f1f1fu},
      {kRegQpTable0 + 12, "QP_TABLE3", RegInfo::RW, 0x100e0d0cu, 0x1f1f1f1fu},
      {kRegThresh0 + 0, "THRESH0", RegInfo::RW, 0x40302010u, 0xffffffffu},
      {kRegThresh0 + 4, "THRESH1", RegInfo::RW, 0x80706050u, 0xffffffffu},
      {kRegThresh0 + 8, "THRESH2", RegInfo::RW, 0xc0b0a090u, 0xffffffffu},
      {kRegThresh0 + 12, "THRESH3", RegInfo::RW, 0x00f0e0d0u, 0x00ffffffu},
      {kRegDrvChunk, "DRV_CHUNK", RegInfo::RO, 0, 0},
      {kRegDrvRate, "DRV_RATE", RegInfo::RO, 0, 0},
      {kRegDrvDelay, "DRV_DELAY", RegInfo::RO, 0, 0},
      {kRegDrvMux, "DRV_MUX", RegInfo::RO, 0, 0},
      {kRegDrvLatency, "DRV_LATENCY", RegInfo::RO, 0, 0},
      {kRegDrvBuffer, "DRV_BUFFER", RegInfo::RO, 0, 0},
      {kRegDrvLag, "DRV_LAG", RegInfo::RO, 0, 0},
      {kRegDrvDeal, "DRV_DEAL", RegInfo::RO, 0, 0},
      {kRegDrvSlice, "DRV_SLICE", RegInfo::RO, 0, 0},
      {kRegFrameCount, "FRAME_COUNT", RegInfo::RO, 0, 0},
      {kRegFrameBytes, "FRAME_BYTES", RegInfo::RO, 0, 0},
      {kRegFrameBits, "FRAME_BITS", RegInfo::RO, 0, 0},
      {kRegFrameStuff, "FRAME_STUFF", RegInfo::RO, 0, 0},
  };
  for (uint32_t q = 0; q < udc::kNumQp; ++q)
    m.push_back({kRegQpHist0 + 4 * q, "QP_HIST", RegInfo::RO, 0, 0});
  return m;
}

std::string reg_name(const RegInfo& r) {
  if (r.addr >= kRegQpHist0) return "QP_HIST" + std::to_string((r.addr - kRegQpHist0) / 4);
  return r.name;
}

uint32_t strobe_mask(uint8_t strb) {
  uint32_t m = 0;
  for (int b = 0; b < 4; ++b)
    if ((strb >> b) & 1) m |= 0xffu << (8 * b);
  return m;
}

// STREAM HELPERS
void push_frame(Env& env, const udc::Config& cfg, const udc::Picture& pic, int frame, bool gated) {
  for (int y = 0; y < cfg.pic_height; ++y) {
    for (int b = 0; b < cfg.pic_width / kBeatPix; ++b) {
      InBeat beat;
      beat.frame = frame;
      beat.line = y;
      beat.beat = b;
      beat.user = y == 0 && b == 0;
      beat.last = b == cfg.pic_width / kBeatPix - 1;
      beat.gated = gated && beat.user;
      for (int p = 0; p < kBeatPix; ++p)
        for (int c = 0; c < udc::kNumComp; ++c)
          beat.pix[static_cast<size_t>(p)][static_cast<size_t>(c)] = pic.at(kBeatPix * b + p, y, c);
      env.push(beat);
    }
  }
}

long frame_bytes(const udc::Config& cfg) {
  udc::Derived drv;
  udc::derive(cfg, drv);
  return udc::kHeaderBytes + static_cast<long>(cfg.pic_height) * drv.m * drv.chunk_size;
}

long bytes_out(const Env& env) { return env.out_bytes(); }

// Ticks until the input is taken and the output holds the bytes, then a quiet tail
bool drain(Env& env, long bytes, RunReport& rep) {
  const long start = env.cycle();
  while (!(env.source_idle() && bytes_out(env) >= bytes)) {
    env.tick();

    if (env.cycle() - start > kDrainLimit) {
      rep.fail("output incomplete: " + std::to_string(bytes_out(env)) + " of " + std::to_string(bytes) + " bytes");
      return false;
    }
  }
  env.tick(kTail);
  return true;
}

ExpectedFrame expect(const udc::Config& cfg, const udc::Picture& pic, int index, const std::string& image) {
  ExpectedFrame e;
  e.index = index;
  e.image = image;
  e.cfg = cfg;
  e.picture = pic;
  return e;
}

void finish_frames(Env& env, const std::vector<ExpectedFrame>& frames, const Settings& settings, RunReport& rep) {
  if (env.sva_errors() > 0)
    rep.fail(std::to_string(env.sva_errors()) + " RTL checker assertions failed (see the log)");
  CheckOptions opt;
  opt.impl = settings.impl;
  opt.out_dir = settings.out_dir;
  opt.tag = rep.label;
  for (const Violation& v : env.violations()) rep.fail("cycle " + std::to_string(v.cycle) + ": " + v.what);
  check_output(frames, env.beats(), env.rec(), env.coded(), opt, rep);
}

uint32_t wait_not_busy(Env& env, RunReport& rep) {
  for (int i = 0; i < 20000; ++i) {
    const uint32_t s = env.apb_read(kRegStatus).data;
    if ((s & kCfgStateMask) != kCfgStateBusy) return s;
  }
  rep.fail("derivation never ends");
  return 0;
}

void write_pending(Env& env, const udc::Config& cfg) {
  for (const RegWrite& w : config_writes(cfg)) env.apb_write(w.addr, w.data);
}

void tick_until(Env& env, long cycle) {
  while (env.cycle() < cycle) env.tick();
}

// Access whose access phase falls in the given cycle; hook runs before the access phase tick
ApbResult apb_at(Env& env, long cycle, bool write, uint32_t addr, uint32_t data,
                 const std::function<void()>& hook = nullptr) {
  if (env.cycle() > cycle - 1)
    throw std::runtime_error("an access phase in cycle " + std::to_string(cycle) + " cannot be placed at cycle " +
                             std::to_string(env.cycle()));
  tick_until(env, cycle - 1);
  env.apb_begin(write, addr, data, write ? 0xf : 0);
  return env.apb_finish(hook);
}

// Assertions of the RTL checkers that failed since the last call
void assertions(Env& env, int& seen, RunReport& rep) {
  if (env.sva_errors() > seen)
    rep.fail(std::to_string(env.sva_errors() - seen) + " RTL checker assertions failed by cycle " +
             std::to_string(env.cycle() - 1) + " (see the log)");
  seen = env.sva_errors();
}

// CONFIGURATIONS OF THE PROCEDURES
udc::Config small_config(int slice_width, int m, int bpc, int bpp16) {
  udc::Config c;
  c.slice_width = slice_width;
  c.pic_width = m * slice_width;
  c.slice_height = 8;
  c.pic_height = 8;
  c.bpc = bpc;
  c.bpp16 = bpp16;
  return c;
}

// REGISTER ACCESS
std::vector<RunReport> reg_access(const Settings& settings, unsigned seed) {
  std::vector<RunReport> out;
  Env env(settings.plusargs, seed);
  env.reset(kResetCycles);
  env.tick(2);
  const std::vector<RegInfo> map = register_map();
  int seen = 0;

  RunReport timing;
  timing.label = "access timing";
  auto access = [&](bool write, uint32_t addr, uint32_t data, uint8_t strb = 0xf) {
    const ApbResult r = env.apb(write, addr, data, write ? strb : 0);
    if (r.wait != 1)
      timing.fail("access to " + hex(addr) + " took " + std::to_string(r.wait) + " access cycles, expected 1");
    return r;
  };

  // reset values
  RunReport reset;
  reset.label = "reset values";
  for (const RegInfo& r : map) {
    const ApbResult got = access(false, r.addr, 0);
    if (got.error) reset.fail(reg_name(r) + " read raises pslverr");
    if (got.data != r.reset) reset.fail(reg_name(r) + " reads " + hex(got.data) + " after reset, expected " + hex(r.reset));
  }
  if (env.irq()) reset.fail("irq high after reset");
  assertions(env, seen, reset);
  out.push_back(reset);

  // write-only commit with the commit bit strobed off: no derivation starts
  RunReport wo;
  wo.label = "write-only";
  access(true, kRegCommit, 1, 0xe);
  env.tick(4);
  if (access(false, kRegStatus, 0).data & kCfgStateMask) wo.fail("a commit without byte 0 strobed started a derivation");
  const ApbResult commit_read = access(false, kRegCommit, 0);
  if (commit_read.data != 0 || commit_read.error) wo.fail("COMMIT reads " + hex(commit_read.data));
  access(true, kRegCommit, 0);
  env.tick(4);
  if (access(false, kRegStatus, 0).data & kCfgStateMask) wo.fail("COMMIT written with 0 started a derivation");

  // read-write: every field bit, reserved bits read 0
  RunReport rw;
  rw.label = "read-write";
  std::mt19937 rng(seed);
  for (const RegInfo& r : map) {
    if (r.access != RegInfo::RW) continue;
    const uint32_t patterns[4] = {0xffffffffu, 0u, 0xa5a5a5a5u, static_cast<uint32_t>(rng())};
    for (uint32_t p : patterns) {
      if (access(true, r.addr, p).error) rw.fail(reg_name(r) + " write raises pslverr");
      const uint32_t got = access(false, r.addr, 0).data;
      if (got != (p & r.mask))
        rw.fail(reg_name(r) + " written " + hex(p) + " reads " + hex(got) + ", expected " + hex(p & r.mask));
    }
    access(true, r.addr, r.reset);
  }
  assertions(env, seen, rw);
  out.push_back(rw);

  // read-only: the write is refused and changes nothing
  RunReport ro;
  ro.label = "read-only";
  for (const RegInfo& r : map) {
    if (r.access != RegInfo::RO) continue;
    const uint32_t before = access(false, r.addr, 0).data;
    const ApbResult w = access(true, r.addr, ~before);
    if (!w.error) ro.fail("write to read-only " + reg_name(r) + " gives no pslverr");
    const uint32_t after = access(false, r.addr, 0).data;
    if (after != before) ro.fail("write to read-only " + reg_name(r) + " changed it to " + hex(after));
  }
  assertions(env, seen, ro);
  out.push_back(ro);
  assertions(env, seen, wo);
  out.push_back(wo);

  // unmapped and misaligned addresses: pslverr and no effect anywhere
  RunReport err;
  err.label = "pslverr";
  for (const RegInfo& r : map)
    if (r.access == RegInfo::RW) access(true, r.addr, r.reset);
  const uint32_t unmapped[] = {0x01c, 0x034, 0x038, 0x03c, 0x060, 0x07c, 0x0a4, 0x0bc, 0x0d0, 0x0fc, 0x15c, 0x200, 0xffc};
  const uint32_t misaligned[] = {0x001, 0x00a, 0x00f, 0x021, 0x022, 0x023, 0x041, 0x052, 0x102};
  auto expect_error = [&](uint32_t addr, const char* kind) {
    if (!access(false, addr, 0).error) err.fail(std::string("read of ") + kind + " address " + hex(addr) + " gives no pslverr");
    if (!access(true, addr, 0xffffffffu).error)
      err.fail(std::string("write to ") + kind + " address " + hex(addr) + " gives no pslverr");
  };
  for (uint32_t a : unmapped) expect_error(a, "unmapped");
  for (uint32_t a : misaligned) expect_error(a, "misaligned");
  if (!access(true, kRegCommit + 1, 1).error) err.fail("misaligned commit gives no pslverr");
  for (const RegInfo& r : map) {
    if (r.access != RegInfo::RW) continue;
    const uint32_t got = access(false, r.addr, 0).data;
    if (got != r.reset) err.fail("refused accesses changed " + reg_name(r) + " to " + hex(got));
  }
  if (access(false, kRegStatus, 0).data & kCfgStateMask) err.fail("a refused access started a derivation");
  assertions(env, seen, err);
  out.push_back(err);

  // byte strobes
  RunReport strobe;
  strobe.label = "pstrb";
  for (uint8_t strb = 0; strb < 16; ++strb) {
    for (const uint32_t addr : {static_cast<uint32_t>(kRegThresh0), static_cast<uint32_t>(kRegPicSize),
                                static_cast<uint32_t>(kRegRcCtrl)}) {
      const RegInfo& r = *std::find_if(map.begin(), map.end(), [&](const RegInfo& x) { return x.addr == addr; });
      const uint32_t base = static_cast<uint32_t>(rng());
      const uint32_t data = static_cast<uint32_t>(rng());
      access(true, addr, base);
      access(true, addr, data, strb);
      const uint32_t expect = ((base & ~strobe_mask(strb)) | (data & strobe_mask(strb))) & r.mask;
      const uint32_t got = access(false, addr, 0).data;
      if (got != expect)
        strobe.fail(reg_name(r) + " with pstrb " + std::to_string(strb) + " reads " + hex(got) + ", expected " +
                    hex(expect));
      access(true, addr, r.reset);
    }
  }
  assertions(env, seen, strobe);
  out.push_back(strobe);

  // write-one-to-clear and the interrupt line
  RunReport w1c;
  w1c.label = "irq and W1C";
  udc::Config cfg = small_config(64, 1, 8, 128);
  program_config(env, cfg, settings.impl, w1c);
  uint32_t irq = access(false, kRegIrqStatus, 0).data;
  if (!(irq & kIrqCfgDone)) w1c.fail("CFG_DONE not set after a valid derivation, IRQ_STATUS " + hex(irq));
  env.tick(1);
  if (env.irq()) w1c.fail("irq high with IRQ_ENABLE 0");
  access(true, kRegIrqEnable, kIrqCfgDone);
  env.tick(1);
  if (!env.irq()) w1c.fail("irq low with CFG_DONE set and enabled");
  access(true, kRegIrqStatus, 0);
  if (!(access(false, kRegIrqStatus, 0).data & kIrqCfgDone)) w1c.fail("writing 0 cleared CFG_DONE");
  access(true, kRegIrqStatus, kIrqCfgDone, 0xe);
  if (!(access(false, kRegIrqStatus, 0).data & kIrqCfgDone)) w1c.fail("W1C without byte 0 strobed cleared CFG_DONE");
  access(true, kRegIrqStatus, kIrqCfgDone);
  irq = access(false, kRegIrqStatus, 0).data;
  if (irq & kIrqCfgDone) w1c.fail("W1C left CFG_DONE set");
  env.tick(1);
  if (env.irq()) w1c.fail("irq high after the clear");
  assertions(env, seen, w1c);
  out.push_back(w1c);
  assertions(env, seen, timing);
  out.push_back(timing);
  for (const Violation& v : env.violations()) out.back().fail("cycle " + std::to_string(v.cycle) + ": " + v.what);
  return out;
}

// STATUS CODES
std::vector<RunReport> cfg_validation(const CaseSpec& spec, const Settings& settings, unsigned seed) {
  std::vector<RunReport> out;
  Env env(settings.plusargs, seed);
  env.reset(kResetCycles);
  env.tick(2);
  bool have_valid = false;
  int seen = 0;
  for (const Validation& v : spec.validations) {
    RunReport rep;
    udc::Derived drv;
    const udc::Status model = udc::derive(v.cfg, drv, settings.impl);
    std::ostringstream label;
    label << "code " << static_cast<int>(model) << " (" << udc::status_name(model) << ") " << v.cfg.pic_width << "x"
          << v.cfg.pic_height << " L " << v.cfg.slice_width << " h " << v.cfg.slice_height << " bpc " << v.cfg.bpc
          << " bpp16 " << v.cfg.bpp16;
    rep.label = label.str();
    if (v.intent >= 0 && v.intent != static_cast<int>(model))
      rep.fail("case intends code " + std::to_string(v.intent) + " but the model derives " +
               std::to_string(static_cast<int>(model)));
    env.apb_write(kRegIrqStatus, 0x3f);
    const bool valid = program_config(env, v.cfg, settings.impl, rep);
    const uint32_t status = env.apb_read(kRegStatus).data;
    const uint32_t irq = env.apb_read(kRegIrqStatus).data;
    if (model == udc::Status::Ok) {
      have_valid = have_valid || valid;
      if (!(irq & kIrqCfgDone) || (irq & kIrqCfgError)) rep.fail("IRQ_STATUS " + hex(irq) + " after a valid derivation");
    } else {
      if ((status & kCfgStateMask) != kCfgStateError) rep.fail("CFG_STATE not error: STATUS " + hex(status));
      if (!(irq & kIrqCfgError) || (irq & kIrqCfgDone)) rep.fail("IRQ_STATUS " + hex(irq) + " after a failed derivation");
      if (static_cast<bool>(status & kStatusReady) != have_valid)
        rep.fail("READY " + std::to_string((status >> 16) & 1) + " after a failed derivation, the older valid set " +
                 (have_valid ? "must stay ready" : "does not exist"));
    }
    for (const Violation& x : env.violations()) rep.fail("cycle " + std::to_string(x.cycle) + ": " + x.what);
    assertions(env, seen, rep);
    out.push_back(rep);
  }
  return out;
}

// RESET RELEASE
std::vector<RunReport> reset_first_cycle(const Settings& settings, Corpus& corpus, unsigned seed) {
  std::vector<RunReport> out;
  const udc::Config cfg = small_config(96, 4, 10, 128);
  const udc::Picture pic = make_picture(corpus.image("testsrc2"), cfg.pic_width, cfg.pic_height, cfg.bpc);
  for (int variant = 0; variant < 2; ++variant) {
    RunReport rep;
    rep.label = variant == 0 ? "write and start of frame in the first cycle" : "read and a stray beat in the first cycle";
    Env env(settings.plusargs, seed + static_cast<unsigned>(variant));
    env.reset(kResetCycles);

    // first cycle after the release: an access and a beat
    if (variant == 0) {
      push_frame(env, cfg, pic, 0, false);
    } else {
      InBeat stray;
      stray.frame = 0;
      stray.line = -1;
      stray.last = true;
      env.push(stray);
    }
    env.release_reset();
    const long release = env.cycle();
    const ApbResult r = variant == 0 ? env.apb_write(kRegPicSize, 0x00100040) : env.apb_read(kRegId);
    if (r.error) rep.fail("first access after the release raises pslverr");
    if (variant == 1 && r.data != 0x55444345u) rep.fail("ID reads " + hex(r.data) + " in the first access");
    if (variant == 0) {
      const uint32_t back = env.apb_read(kRegPicSize).data;
      if (back != 0x00100040u) rep.fail("PIC_SIZE written in the first cycle reads " + hex(back));
    }
    if (env.input_fire_cycle_of(0) < 0) env.tick(64);
    if (env.input_fire_cycle_of(0) < 0) rep.fail("the beat offered in the first cycle is never taken");
    if (!drain(env, 0, rep)) {
      out.push_back(rep);
      continue;
    }
    if (!env.beats().empty()) rep.fail("output sent for input without a valid configuration");
    rep.note("release at cycle " + std::to_string(release) + ", access done at " + std::to_string(r.access_cycle) +
             ", beat taken at " + std::to_string(env.input_fire_cycle_of(0)));

    // then a normal frame
    program_config(env, cfg, settings.impl, rep);
    push_frame(env, cfg, pic, 1, false);
    if (drain(env, frame_bytes(cfg), rep)) finish_frames(env, {expect(cfg, pic, 1, "testsrc2")}, settings, rep);
    out.push_back(rep);
  }
  return out;
}

// RACES
// Cycles of configuration events at the ports, from the interface note
constexpr long kTderive = 442;
constexpr long kTcheck = 23;
constexpr long kSinkStall = 1000;
constexpr long kDeriveWatch = 4000;
constexpr long kFreedSetDelay = 2;  // start of frame after the last output beat of the freed set

struct RaceConfigs {
  udc::Config a;
  udc::Config b;
  udc::Config c;
  udc::Config early_bad;  // fails code 5, ends after Tcheck
  udc::Config late_bad;   // fails code 8, ends after Tderive
  udc::Picture pic_a;
  udc::Picture pic_b;
  udc::Picture pic_c;
};

RaceConfigs race_configs(Corpus& corpus) {
  RaceConfigs rc;
  rc.a = small_config(96, 4, 10, 128);
  rc.b = small_config(64, 2, 8, 160);
  rc.c = small_config(48, 2, 8, 144);
  rc.early_bad = rc.a;
  rc.early_bad.bpc = 9;
  rc.late_bad = small_config(16, 1, 8, 96);
  rc.pic_a = make_picture(corpus.image("testsrc2"), rc.a.pic_width, rc.a.pic_height, rc.a.bpc);
  rc.pic_b = make_picture(corpus.image("smptebars"), rc.b.pic_width, rc.b.pic_height, rc.b.bpc);
  rc.pic_c = make_picture(corpus.image("gradients"), rc.c.pic_width, rc.c.pic_height, rc.c.bpc);
  return rc;
}

uint32_t chunk_register(const udc::Config& cfg) {
  udc::Derived drv;
  udc::derive(cfg, drv);
  return udc::derived_registers(drv).chunk;
}

std::string relative(long cycle, long event, const char* name) {
  const long d = cycle - event;
  return std::string(name) + (d > 0 ? "+" + std::to_string(d) : d < 0 ? std::to_string(d) : "");
}

// Access whose setup phase falls in the given cycle
ApbResult read_at(Env& env, long setup, uint32_t addr) { return apb_at(env, setup + 1, false, addr, 0); }

struct StatusFields {
  int state = 0;
  int code = 0;
  int ready = 0;
};

StatusFields status_fields(uint32_t status) {
  return {static_cast<int>(status & kCfgStateMask), static_cast<int>((status >> kStatusCodeShift) & 0xf),
          static_cast<int>((status & kStatusReady) ? 1 : 0)};
}

void expect_status(RunReport& rep, const std::string& when, uint32_t status, StatusFields want) {
  const StatusFields got = status_fields(status);
  if (got.state != want.state || got.code != want.code || got.ready != want.ready) {
    std::ostringstream os;
    os << "STATUS read with setup in " << when << " is " << hex(status) << " (CFG_STATE " << got.state << ", CODE "
       << got.code << ", READY " << got.ready << "), expected CFG_STATE " << want.state << ", CODE " << want.code
       << ", READY " << want.ready;
    rep.fail(os.str());
  }
}

// irq in every cycle of [from, to] must match the expected level
void expect_irq(Env& env, RunReport& rep, long from, long to, bool level, long event, const char* name) {
  tick_until(env, to + 1);
  for (long c = from; c <= to; ++c) {
    if (env.irq_at(c) != level) {
      rep.fail("irq " + std::string(env.irq_at(c) ? "high" : "low") + " in cycle " + relative(c, event, name) +
               ", expected " + (level ? "high" : "low") + " from " + relative(from, event, name) + " to " +
               relative(to, event, name));
      return;
    }
  }
}

void expect_accept(Env& env, RunReport& rep, size_t index, long cycle, long event, const char* name) {
  const long taken = env.input_fire_cycle_of(index);
  if (taken != cycle)
    rep.fail("start of frame accepted in cycle " + (taken < 0 ? std::string("never") : relative(taken, event, name)) +
             ", offered from " + relative(cycle, event, name) + " with s_axis_tready expected high");
}

std::vector<RunReport> reg_races(const Settings& settings, Corpus& corpus, unsigned seed) {
  std::vector<RunReport> out;
  const RaceConfigs rc = race_configs(corpus);
  auto fresh = [&]() {
    std::unique_ptr<Env> env(new Env(settings.plusargs, seed));
    env->reset(kResetCycles);
    env->tick(2);
    return env;
  };
  auto check_env = [&](Env& env, RunReport& rep) {
    int seen = 0;
    assertions(env, seen, rep);
    for (const Violation& v : env.violations()) rep.fail("cycle " + std::to_string(v.cycle) + ": " + v.what);
  };
  auto close = [&](Env& env, RunReport& rep) {
    check_env(env, rep);
    out.push_back(rep);
  };
  const uint32_t chunk_a = chunk_register(rc.a);
  const uint32_t chunk_b = chunk_register(rc.b);
  const uint32_t chunk_c = chunk_register(rc.c);
  {
    RunReport rep;
    rep.label = "race configurations";
    const std::pair<const udc::Config*, udc::Status> model[] = {{&rc.a, udc::Status::Ok},
                                                               {&rc.b, udc::Status::Ok},
                                                               {&rc.c, udc::Status::Ok},
                                                               {&rc.early_bad, udc::Status::Bpc},
                                                               {&rc.late_bad, udc::Status::ForcedSize}};
    for (const auto& m : model) {
      udc::Derived drv;
      if (udc::derive(*m.first, drv, settings.impl) != m.second)
        rep.fail("case error: a race configuration does not derive code " + std::to_string(static_cast<int>(m.second)));
    }
    if (chunk_a == chunk_b || chunk_b == chunk_c || chunk_a == chunk_c)
      rep.fail("case error: DRV_CHUNK does not tell the sets apart");
    out.push_back(rep);
    if (!rep.pass()) return out;
  }

  // END OF A DERIVATION: READS, IRQ_STATUS AND irq AROUND E
  struct EndCase {
    const char* label;
    const udc::Config* cfg;
    long duration;
    StatusFields after;
    uint32_t irq_bit;
    uint32_t chunk;  // DRV_CHUNK from E + 1, 0 when undefined
  };
  const EndCase ends[] = {
      {"valid set, E = A + Tderive", &rc.a, kTderive, {kCfgStateValid, 0, 1}, kIrqCfgDone, chunk_a},
      {"code 8, E = A + Tderive", &rc.late_bad, kTderive, {kCfgStateError, 8, 0}, kIrqCfgError, 0},
      {"code 5, E = A + Tcheck", &rc.early_bad, kTcheck, {kCfgStateError, 5, 0}, kIrqCfgError, 0},
  };
  for (const EndCase& ec : ends) {
    RunReport rep;
    rep.label = std::string("end of derivation, ") + ec.label;
    std::ostringstream seen;
    for (int probe = 0; probe < 3; ++probe) {
      for (int offset = 0; offset <= 1; ++offset) {
        if (probe == 2 && !ec.chunk) continue;
        auto env = fresh();
        env->apb_write(kRegIrqEnable, kIrqCfgDone | kIrqCfgError);
        write_pending(*env, *ec.cfg);
        const long a = env->apb_write(kRegCommit, 1).access_cycle;
        const long e = a + ec.duration;
        const long setup = e + offset;
        const std::string when = relative(setup, e, "E");
        if (probe == 0) {
          const uint32_t s = read_at(*env, setup, kRegStatus).data;
          expect_status(rep, when, s, offset ? ec.after : StatusFields{kCfgStateBusy, 0, 0});
          seen << " STATUS@" << when << "=" << hex(s);
        } else if (probe == 1) {
          const uint32_t irq = read_at(*env, setup, kRegIrqStatus).data;
          if (static_cast<bool>(irq & ec.irq_bit) != static_cast<bool>(offset))
            rep.fail("IRQ_STATUS read with setup in " + when + " is " + hex(irq));
        } else {
          const uint32_t chunk = read_at(*env, setup, kRegDrvChunk).data;
          const uint32_t want = offset ? ec.chunk : 0;
          if (chunk != want)
            rep.fail("DRV_CHUNK read with setup in " + when + " is " + hex(chunk) + ", expected " + hex(want));
        }
        expect_irq(*env, rep, a, e, false, e, "E");
        expect_irq(*env, rep, e + 1, e + 3, true, e, "E");
        if (probe == 0 && offset == 0) {
          // where the event shows when it is not in E + 1
          long rise = -1;
          for (long c = a; c < e + kDeriveWatch && rise < 0; ++c) {
            tick_until(*env, c + 1);
            if (env->irq_at(c)) rise = c;
          }
          seen << " irq rises in " << (rise < 0 ? std::string("none") : relative(rise, e, "E"));
        }
        check_env(*env, rep);
      }
    }
    rep.note("reads:" + seen.str());
    out.push_back(rep);
  }

  // COMMIT AGAINST THE END OF A DERIVATION
  // The second commit is B. Its access phase in E - 2 or E - 1 discards the
  // derivation of A; in E or E + 1 the derivation of A is published first.
  for (int d = -2; d <= 1; ++d) {
    RunReport rep;
    rep.label = "commit with access phase in " + relative(d, 0, "E");
    auto env = fresh();
    env->apb_write(kRegIrqEnable, kIrqCfgDone | kIrqCfgError);
    write_pending(*env, rc.a);
    const long a1 = env->apb_write(kRegCommit, 1).access_cycle;
    const long e = a1 + kTderive;
    write_pending(*env, rc.b);  // pending writes while busy
    const long a2 = apb_at(*env, e + d, true, kRegCommit, 1).access_cycle;
    const long e2 = a2 + kTderive;
    const bool kept = d >= 0;
    const long setup = d == 1 ? e + 2 : e + 1;
    expect_status(rep, relative(setup, e, "E"), read_at(*env, setup, kRegStatus).data,
                  {kCfgStateBusy, 0, kept ? 1 : 0});
    const uint32_t chunk = read_at(*env, setup + 2, kRegDrvChunk).data;
    if (chunk != (kept ? chunk_a : 0u))
      rep.fail("DRV_CHUNK after E reads " + hex(chunk) + ", expected " + hex(kept ? chunk_a : 0u) +
               (kept ? " (derivation of A published)" : " (derivation of A discarded)"));
    expect_irq(*env, rep, e + 1, e + 1, kept, e, "E");
    const long cleared = env->apb_write(kRegIrqStatus, kIrqCfgDone).access_cycle;
    expect_irq(*env, rep, cleared + 1, e2, false, e2, "E2");
    expect_irq(*env, rep, e2 + 1, e2 + 2, true, e2, "E2");
    expect_status(rep, "E2+1 or later", read_at(*env, std::max(env->cycle(), e2 + 1), kRegStatus).data,
                  {kCfgStateValid, 0, 1});
    const uint32_t chunk2 = env->apb_read(kRegDrvChunk).data;
    if (chunk2 != chunk_b)
      rep.fail("DRV_CHUNK after the second derivation reads " + hex(chunk2) + ", expected B " + hex(chunk_b));
    rep.note("E = A + " + std::to_string(kTderive) + " = cycle " + std::to_string(e) + ", second commit in " +
             std::to_string(a2) + ", its end E2 = " + std::to_string(e2));
    close(*env, rep);
  }

  // PENDING WRITE AGAINST THE END OF A DERIVATION
  for (int d = -1; d <= 0; ++d) {
    RunReport rep;
    rep.label = "pending write with access phase in " + relative(d, 0, "E");
    auto env = fresh();
    env->apb_write(kRegIrqEnable, kIrqCfgDone | kIrqCfgError);
    write_pending(*env, rc.a);
    const long e = env->apb_write(kRegCommit, 1).access_cycle + kTderive;
    write_pending(*env, rc.early_bad);
    const uint32_t slice_b = config_writes(rc.b)[2].data;
    apb_at(*env, e + d, true, kRegSliceSize, slice_b);
    expect_irq(*env, rep, e + 1, e + 1, true, e, "E");
    expect_status(rep, "E+2", read_at(*env, e + 2, kRegStatus).data, {kCfgStateValid, 0, 1});
    if (env->apb_read(kRegDrvChunk).data != chunk_a) rep.fail("a pending write touched the derivation in flight");
    if (env->apb_read(kRegSliceSize).data != slice_b) rep.fail("the pending write was lost");
    close(*env, rep);
  }

  // START OF FRAME AGAINST THE END OF A DERIVATION
  // A start accepted in E or earlier takes A, one in E + 1 takes B; the frame
  // after it takes B in every case.
  for (int d = -1; d <= 1; ++d) {
    RunReport rep;
    rep.label = "start of frame in " + relative(d, 0, "E");
    auto env = fresh();
    program_config(*env, rc.a, settings.impl, rep);
    write_pending(*env, rc.b);
    const long e = env->apb_write(kRegCommit, 1).access_cycle + kTderive;
    const bool takes_a = d <= 0;
    const udc::Config& first = takes_a ? rc.a : rc.b;
    const udc::Picture& first_pic = takes_a ? rc.pic_a : rc.pic_b;
    push_frame(*env, first, first_pic, 0, true);
    const size_t second = env->queue().size();
    push_frame(*env, rc.b, rc.pic_b, 1, true);
    tick_until(*env, e + d);
    env->open_frame(0);
    env->open_frame(1);
    env->tick();
    expect_accept(*env, rep, 0, e + d, e, "E");
    if (drain(*env, frame_bytes(first) + frame_bytes(rc.b), rep))
      finish_frames(*env, {expect(first, first_pic, 0, takes_a ? "testsrc2" : "smptebars"),
                           expect(rc.b, rc.pic_b, 1, "smptebars")},
                    settings, rep);
    rep.note("second frame accepted from cycle " + std::to_string(env->input_fire_cycle_of(second)));
    close(*env, rep);
  }

  // COMMIT AND START OF FRAME
  // A commit never changes the ready set, so a start in or next to the cycle
  // the commit takes effect takes A; the frame after the end of B takes B.
  for (int d = -1; d <= 1; ++d) {
    RunReport rep;
    rep.label = "commit with access phase in " + relative(d, 0, "S") + " of a start of frame in S";
    auto env = fresh();
    program_config(*env, rc.a, settings.impl, rep);
    write_pending(*env, rc.b);
    push_frame(*env, rc.a, rc.pic_a, 0, true);
    const size_t second = env->queue().size();
    push_frame(*env, rc.b, rc.pic_b, 1, true);
    const long s = env->cycle() + 8;
    long a = -1;
    if (d == 0) {
      a = apb_at(*env, s, true, kRegCommit, 1, [&]() { env->open_frame(0); }).access_cycle;
    } else if (d < 0) {
      a = apb_at(*env, s + d, true, kRegCommit, 1).access_cycle;
      tick_until(*env, s);
      env->open_frame(0);
    } else {
      tick_until(*env, s);
      env->open_frame(0);
      a = apb_at(*env, s + d, true, kRegCommit, 1).access_cycle;
    }
    env->tick();
    expect_accept(*env, rep, 0, s, s, "S");
    const long e = a + kTderive;
    tick_until(*env, e + 1);
    env->open_frame(1);
    if (drain(*env, frame_bytes(rc.a) + frame_bytes(rc.b), rep))
      finish_frames(*env, {expect(rc.a, rc.pic_a, 0, "testsrc2"), expect(rc.b, rc.pic_b, 1, "smptebars")}, settings,
                    rep);
    if (env->input_fire_cycle_of(second) <= e)
      rep.fail("harness: the second frame started before the end of B");
    close(*env, rep);
  }

  // COMMIT, END OF DERIVATION AND START OF FRAME TOGETHER
  // Commit of C in E - 1 meets the end of B: the frame takes A, B is dropped and
  // C ends in E - 1 + Tderive. Commit of C in E does not meet it: B is published.
  for (int d = -1; d <= 0; ++d) {
    RunReport rep;
    rep.label = "commit of C with access phase in " + relative(d, 0, "E") + " of B and start of frame in E";
    auto env = fresh();
    program_config(*env, rc.a, settings.impl, rep);
    env->apb_write(kRegIrqStatus, 0x3f);
    env->apb_write(kRegIrqEnable, kIrqCfgDone | kIrqCfgError);
    write_pending(*env, rc.b);
    const long e = env->apb_write(kRegCommit, 1).access_cycle + kTderive;
    write_pending(*env, rc.c);
    push_frame(*env, rc.a, rc.pic_a, 0, true);
    const size_t second = env->queue().size();
    push_frame(*env, rc.c, rc.pic_c, 1, true);
    long a = -1;
    if (d == 0) {
      a = apb_at(*env, e, true, kRegCommit, 1, [&]() { env->open_frame(0); }).access_cycle;
    } else {
      a = apb_at(*env, e + d, true, kRegCommit, 1).access_cycle;
      tick_until(*env, e);
      env->open_frame(0);
    }
    env->tick();
    expect_accept(*env, rep, 0, e, e, "E");
    const long ec = a + kTderive;
    const bool published = d == 0;
    expect_irq(*env, rep, e + 1, e + 1, published, e, "E");
    expect_status(rep, "E+2", read_at(*env, e + 2, kRegStatus).data, {kCfgStateBusy, 0, 1});
    const uint32_t chunk = env->apb_read(kRegDrvChunk).data;
    if (chunk != (published ? chunk_b : chunk_a))
      rep.fail("DRV_CHUNK while C derives reads " + hex(chunk) + ", expected " + (published ? "B " : "A ") +
               hex(published ? chunk_b : chunk_a));
    const long cleared = env->apb_write(kRegIrqStatus, kIrqCfgDone).access_cycle;
    expect_irq(*env, rep, cleared + 1, ec, false, ec, "EC");
    expect_irq(*env, rep, ec + 1, ec + 1, true, ec, "EC");
    env->open_frame(1);
    if (drain(*env, frame_bytes(rc.a) + frame_bytes(rc.c), rep))
      finish_frames(*env, {expect(rc.a, rc.pic_a, 0, "testsrc2"), expect(rc.c, rc.pic_c, 1, "gradients")}, settings,
                    rep);
    if (env->input_fire_cycle_of(second) <= ec) rep.fail("harness: the second frame started before the end of C");
    close(*env, rep);
  }

  // W1C AGAINST A NEW EVENT ON THE SAME BIT
  struct W1cCase {
    const char* label;
    const udc::Config* cfg;
    long duration;
    uint32_t bit;
  };
  const W1cCase w1cs[] = {{"CFG_DONE", &rc.b, kTderive, kIrqCfgDone},
                          {"CFG_ERROR", &rc.early_bad, kTcheck, kIrqCfgError}};
  for (const W1cCase& wc : w1cs) {
    for (int d = -1; d <= 1; ++d) {
      RunReport rep;
      rep.label = std::string("W1C of ") + wc.label + " with access phase in " + relative(d, 0, "E");
      auto env = fresh();
      env->apb_write(kRegIrqEnable, wc.bit);
      write_pending(*env, *wc.cfg);
      env->apb_write(kRegCommit, 1);
      wait_not_busy(*env, rep);
      const long e = env->apb_write(kRegCommit, 1).access_cycle + wc.duration;
      apb_at(*env, e + d, true, kRegIrqStatus, wc.bit);
      // the clear takes effect in the cycle after its access phase, the event in E + 1
      if (d == -1) {
        expect_irq(*env, rep, e - 1, e - 1, true, e, "E");
        expect_irq(*env, rep, e, e, false, e, "E");
        expect_irq(*env, rep, e + 1, e + 3, true, e, "E");
      } else if (d == 0) {
        expect_irq(*env, rep, e - 1, e + 3, true, e, "E");
      } else {
        expect_irq(*env, rep, e - 1, e + 1, true, e, "E");
        expect_irq(*env, rep, e + 2, e + 3, false, e, "E");
      }
      const bool set = env->apb_read(kRegIrqStatus).data & wc.bit;
      if (set != (d <= 0)) rep.fail(std::string(wc.label) + (set ? " set" : " clear") + " after the W1C");
      close(*env, rep);
    }
  }

  // LAST PACKET OF A FRAME AND A START OF FRAME WAITING FOR A FREE SET
  // The link stalls before the last packet of frame 0 while frame 1 holds the
  // other set, so the start of frame 2 waits. It is accepted from the second
  // cycle after the last beat of frame 0 leaves, and nothing else holds it.
  {
    RunReport rep;
    rep.label = "last packet and a start of frame waiting for a free set";
    auto env = fresh();
    program_config(*env, rc.a, settings.impl, rep);
    SinkPattern sink;
    sink.mode = SinkPattern::Long;
    sink.stall = kSinkStall;
    sink.packets = {rc.a.pic_height};  // header and all but the last line packet
    env->set_sink(sink);
    size_t starts[3];
    for (int f = 0; f < 3; ++f) {
      starts[f] = env->queue().size();
      push_frame(*env, rc.a, rc.pic_a, f, false);
    }
    // both sets in use while the start of frame 2 waits
    bool probed = false;
    for (long guard = 0; guard < kDrainLimit && env->input_fire_cycle_of(starts[2]) < 0; ++guard) {
      if (!probed && env->source_pos() == starts[2] && env->input_offer_cycle_of(starts[2]) >= 0 &&
          env->out_packets() >= rc.a.pic_height && env->cycle() > env->input_offer_cycle_of(starts[2]) + 8) {
        const uint32_t s = env->apb_read(kRegStatus).data;
        if ((s & kStatusSetsBusy) != kStatusSetsBusy)
          rep.fail("STATUS " + hex(s) + " while a start of frame waits, expected SET0_BUSY and SET1_BUSY");
        probed = true;
        continue;
      }
      env->tick();
    }
    const long frame_bytes_a = frame_bytes(rc.a);
    if (drain(*env, 3 * frame_bytes_a, rep)) {
      long last_beat = -1;
      long bytes = 0;
      for (const OutBeat& b : env->beats()) {
        bytes += __builtin_popcount(b.keep);
        if (bytes == frame_bytes_a) {
          last_beat = b.cycle;
          break;
        }
      }
      const long offered = env->input_offer_cycle_of(starts[2]);
      const long taken = env->input_fire_cycle_of(starts[2]);
      if (!probed || offered < 0 || offered >= last_beat)
        rep.fail("harness: the start of frame 2 did not wait for frame 0 (offered in " + std::to_string(offered) +
                 ", last beat of frame 0 in " + std::to_string(last_beat) + ")");
      else if (taken != last_beat + kFreedSetDelay)
        rep.fail("start of frame 2 accepted in cycle " + relative(taken, last_beat, "T") +
                 ", T the last beat of frame 0 on m_axis; expected " +
                 relative(last_beat + kFreedSetDelay, last_beat, "T"));
      rep.note("frame 0 last beat T = " + std::to_string(last_beat) + ", start of frame 2 offered in " +
               std::to_string(offered) + ", accepted in " + relative(taken, last_beat, "T"));
      finish_frames(*env, {expect(rc.a, rc.pic_a, 0, "testsrc2"), expect(rc.a, rc.pic_a, 1, "testsrc2"),
                           expect(rc.a, rc.pic_a, 2, "testsrc2")},
                    settings, rep);
    }
    const uint32_t irq = env->apb_read(kRegIrqStatus).data;
    if (irq & (kIrqUnderflow | kIrqOverflow))
      rep.fail("IRQ_STATUS " + hex(irq) + " after a stall within the lag budget");
    close(*env, rep);
  }
  return out;
}

// DERIVATION SWEEP
constexpr int kSweepCount = 400;
constexpr size_t kFailureCap = 40;
constexpr int kEdgeProbeEvery = 4;  // one commit in four also reads STATUS with setup in E

// Every programmable range, weighted so that about a third of the draws derive code 0
udc::Config sweep_config(std::mt19937& rng) {
  auto pick = [&](int lo, int hi) { return std::uniform_int_distribution<int>(lo, hi)(rng); };
  auto chance = [&](double p) { return std::uniform_real_distribution<double>(0.0, 1.0)(rng) < p; };
  udc::Config c;
  c.enable = chance(0.9);
  c.ich_en = chance(0.06);
  c.bp_en = chance(0.06);

  // geometry
  c.slice_width = chance(0.04) ? pick(4, 1100) : 4 * pick(1, 275);
  if (chance(0.05))
    c.pic_width = chance(0.5) ? 5 * c.slice_width : pick(1, 8191);
  else
    c.pic_width = pick(1, 4) * c.slice_width;
  c.slice_height = pick(6, 66);
  const int rows = pick(1, 4);
  if (chance(0.02))
    c.pic_height = 0;
  else if (chance(0.05))
    c.pic_height = rows * c.slice_height + pick(1, c.slice_height - 1);
  else
    c.pic_height = rows * c.slice_height;

  // format and rate
  const int legal_bpc[] = {8, 10, 12};
  c.bpc = chance(0.8) ? legal_bpc[pick(0, 2)] : pick(7, 13);
  c.chroma = chance(0.7) ? udc::kChroma444 : pick(0, 3);
  c.ycbcr = chance(0.5);
  c.bpp16 = pick(90, 200);
  const int gap_kind = pick(0, 9);
  c.gap = gap_kind < 4 ? 0 : gap_kind < 7 ? pick(0, 40) : pick(0, 400);

  // rate control
  c.flat_qp = pick(0, 31);
  c.first_line_offset = pick(-16, 15);
  c.flat_threshold = pick(0, 255);
  for (int& q : c.qp_table) q = pick(0, 31);
  for (int& t : c.thresh_frac) t = pick(0, 255);
  if (chance(0.5)) std::sort(c.thresh_frac.begin(), c.thresh_frac.end());
  return c;
}

std::string config_text(const udc::Config& c) {
  std::ostringstream os;
  os << c.pic_width << "x" << c.pic_height << " L " << c.slice_width << " h " << c.slice_height << " bpc " << c.bpc
     << " chroma " << c.chroma << (c.ycbcr ? " YCbCr" : " RGB") << " bpp16 " << c.bpp16 << " gap " << c.gap
     << " ich " << c.ich_en << " bp " << c.bp_en << " enable " << c.enable;
  return os.str();
}

// Failures past the cap are only counted
struct CappedReport {
  RunReport& rep;
  long dropped = 0;
  void fail(const std::string& msg) {
    if (rep.failures.size() < kFailureCap) rep.fail(msg);
    else ++dropped;
  }
};

bool early_code(udc::Status s) { return s >= udc::Status::SliceWidth && s <= udc::Status::Bpp; }

std::vector<RunReport> cfg_derive_sweep(const CaseSpec& spec, const Settings& settings, Corpus& corpus,
                                        unsigned seed) {
  std::vector<RunReport> out;
  const int count = spec.args.count("count") ? std::stoi(spec.args.at("count")) : kSweepCount;
  Env env(settings.plusargs, seed);
  env.reset(kResetCycles);
  env.tick(2);
  env.apb_write(kRegIrqEnable, kIrqCfgDone | kIrqCfgError);
  int seen = 0;

  RunReport rep;
  rep.label = "derivation sweep";
  CappedReport capped{rep};
  std::mt19937 rng(seed);
  std::map<int, int> codes;
  StatusFields last{kCfgStateNone, 0, 0};
  const long start = env.cycle();
  int edge_probes = 0;
  for (int i = 0; i < count; ++i) {
    const udc::Config cfg = sweep_config(rng);
    udc::Derived drv;
    const udc::Status model = udc::derive(cfg, drv, settings.impl);
    const int code = static_cast<int>(model);
    ++codes[code];
    const std::string what = "config " + std::to_string(i) + " (" + config_text(cfg) + ", model code " +
                             std::to_string(code) + ")";

    // program and commit
    env.apb_write(kRegIrqStatus, 0x3f);
    for (const RegWrite& w : config_writes(cfg))
      if (env.apb_write(w.addr, w.data).error) capped.fail(what + ": pslverr on a write of " + hex(w.addr));
    const long a = env.apb_write(kRegCommit, 1).access_cycle;
    const long e = a + (early_code(model) ? kTcheck : kTderive);

    // the old state up to E, the new one from E + 1
    const StatusFields after{model == udc::Status::Ok ? static_cast<int>(kCfgStateValid)
                                                       : static_cast<int>(kCfgStateError),
                             code, (model == udc::Status::Ok || last.ready) ? 1 : 0};
    auto check_status = [&](long setup, StatusFields want) {
      const uint32_t s = read_at(env, setup, kRegStatus).data;
      const StatusFields got = status_fields(s);
      if (got.state != want.state || got.code != want.code || got.ready != want.ready) {
        std::ostringstream os;
        os << what << ": STATUS with setup in " << relative(setup, e, "E") << " reads " << hex(s) << " (CFG_STATE "
           << got.state << ", CODE " << got.code << ", READY " << got.ready << "), expected CFG_STATE " << want.state
           << ", CODE " << want.code << ", READY " << want.ready;
        capped.fail(os.str());
      }
    };
    if (i % kEdgeProbeEvery == kEdgeProbeEvery - 1) {
      check_status(e, {static_cast<int>(kCfgStateBusy), last.code, last.ready});
      ++edge_probes;
    }
    check_status(std::max(env.cycle(), e + 1), after);
    last = after;

    // derived registers of a valid set
    if (model == udc::Status::Ok) {
      const udc::DerivedRegs regs = udc::derived_registers(drv);
      const std::pair<const char*, std::pair<uint32_t, uint32_t>> expected[] = {
          {"DRV_CHUNK", {kRegDrvChunk, regs.chunk}},     {"DRV_RATE", {kRegDrvRate, regs.rate}},
          {"DRV_DELAY", {kRegDrvDelay, regs.delay}},     {"DRV_MUX", {kRegDrvMux, regs.mux}},
          {"DRV_LATENCY", {kRegDrvLatency, regs.latency}}, {"DRV_BUFFER", {kRegDrvBuffer, regs.buffer}},
          {"DRV_LAG", {kRegDrvLag, regs.lag}},           {"DRV_DEAL", {kRegDrvDeal, regs.deal}},
          {"DRV_SLICE", {kRegDrvSlice, regs.slice}}};
      for (const auto& x : expected) {
        const uint32_t got = env.apb_read(x.second.first).data;
        if (got != x.second.second)
          capped.fail(what + ": " + x.first + " reads " + hex(got) + ", model " + hex(x.second.second));
      }
    }

    // event bit and interrupt line
    const uint32_t irq = env.apb_read(kRegIrqStatus).data & (kIrqCfgDone | kIrqCfgError);
    const uint32_t want_irq = model == udc::Status::Ok ? kIrqCfgDone : kIrqCfgError;
    if (irq != want_irq) capped.fail(what + ": IRQ_STATUS configuration bits " + hex(irq) + ", expected " + hex(want_irq));
    for (long c = a; c <= e + 1; ++c) {
      if (env.irq_at(c) != (c > e)) {
        capped.fail(what + ": irq " + (env.irq_at(c) ? "high" : "low") + " in cycle " + relative(c, e, "E"));
        break;
      }
    }
  }
  if (capped.dropped) rep.fail(std::to_string(capped.dropped) + " further failures not listed");

  std::ostringstream hist;
  for (const auto& c : codes) hist << " " << c.first << ":" << c.second;
  rep.note(std::to_string(count) + " configurations in " + std::to_string(env.cycle() - start) +
           " cycles, STATUS also read in E for " + std::to_string(edge_probes) + ", codes" + hist.str());
  if (codes[0] < count / 5) rep.fail("case error: only " + std::to_string(codes[0]) + " draws derive code 0");
  for (const Violation& v : env.violations()) capped.fail("cycle " + std::to_string(v.cycle) + ": " + v.what);
  assertions(env, seen, rep);
  out.push_back(rep);

  // READY SET AFTER ERRORS
  // A small valid set, then a late and an early failure: the frame that
  // follows is coded under the valid set.
  RunReport ready;
  ready.label = "ready set kept over failed derivations";
  const udc::Config valid = small_config(64, 2, 8, 144);
  const udc::Config late_bad = small_config(16, 1, 8, 96);
  udc::Config early_bad = valid;
  early_bad.bpc = 9;
  udc::Derived drv;
  if (udc::derive(late_bad, drv, settings.impl) != udc::Status::ForcedSize ||
      udc::derive(early_bad, drv, settings.impl) != udc::Status::Bpc) {
    ready.fail("case error: the failing sets do not derive codes 8 and 5");
    out.push_back(ready);
    return out;
  }
  if (program_config(env, valid, settings.impl, ready)) {
    const std::pair<const udc::Config*, StatusFields> failing[] = {{&late_bad, {kCfgStateError, 8, 1}},
                                                                   {&early_bad, {kCfgStateError, 5, 1}}};
    for (const auto& f : failing) {
      write_pending(env, *f.first);
      const long a = env.apb_write(kRegCommit, 1).access_cycle;
      const long e = a + (f.second.code == 5 ? kTcheck : kTderive);
      expect_status(ready, relative(e + 1, e, "E"), read_at(env, e + 1, kRegStatus).data, f.second);
    }
    const udc::Picture pic = make_picture(corpus.image("testsrc2"), valid.pic_width, valid.pic_height, valid.bpc);
    push_frame(env, valid, pic, 0, false);
    if (drain(env, frame_bytes(valid), ready)) finish_frames(env, {expect(valid, pic, 0, "testsrc2")}, settings, ready);
  }
  for (const Violation& v : env.violations()) ready.fail("cycle " + std::to_string(v.cycle) + ": " + v.what);
  assertions(env, seen, ready);
  out.push_back(ready);
  return out;
}

// LINK STALL MARGIN
// The lag budget in cycles is the stall during which a core can keep coding:
// each 3-cycle slot adds at most ceil(B / G) bits. A stall that starts after a
// chosen packet runs the same as any longer one until it ends, so one long
// stall shows the cycle UNDERFLOW first rises, and shorter runs confirm it.
constexpr long kProbeStall = 4000;
constexpr int kConfirmSteps = 8;

std::vector<RunReport> stall_margin(const CaseSpec& spec, const Settings& settings, Corpus& corpus, unsigned seed) {
  std::vector<RunReport> out;
  udc::Config cfg;
  std::string image = "noise";
  std::vector<int> packets;
  bool quarter_backlog = false;
  for (const auto& kv : spec.args) {
    if (kv.first == "image") {
      image = kv.second;
    } else if (kv.first == "quarter_backlog") {
      quarter_backlog = std::stoi(kv.second) != 0;
    } else if (kv.first == "packets") {
      std::stringstream ss(kv.second);
      std::string item;
      while (std::getline(ss, item, ':')) packets.push_back(std::stoi(item));
    } else {
      apply_config_key(cfg, kv.first, kv.second);
    }
  }
  udc::Derived drv;
  RunReport setup;
  setup.label = "configuration";
  if (udc::derive(cfg, drv, settings.impl) != udc::Status::Ok || packets.empty()) {
    setup.fail("case error: the configuration is rejected by the model or no packet is given");
    out.push_back(setup);
    return out;
  }
  auto stall_for_lag = [&](int lag) { return 3L * lag / drv.group_rate_max; };
  const long allowed = stall_for_lag(drv.lag);
  std::printf("MEASURE %s lag budget %d bits at ceil(B / G) = %d bits per slot: a link stall of %ld cycles is "
              "allowed\n",
              spec.name.c_str(), drv.lag, drv.group_rate_max, allowed);

  // A budget that counts a quarter chunk of interleave backlog per earlier
  // column overstates the stall with two or three columns. Column 0 starts a
  // stall after a packet with about Bint due bits, so a stall of that length
  // must raise UNDERFLOW.
  long quarter_allowed = -1;
  if (quarter_backlog) {
    const int quarter_bint = 8 * (((drv.m - 1) * drv.chunk_size + 3) / 4);
    const int quarter_lag = drv.lag + drv.Bint - quarter_bint;
    quarter_allowed = stall_for_lag(quarter_lag);
    std::printf("MEASURE %s with a quarter chunk per earlier column: Bint %d bits against %d, lag budget %d bits, a "
                "stall of %ld cycles\n",
                spec.name.c_str(), quarter_bint, drv.Bint, quarter_lag, quarter_allowed);
    if (quarter_allowed <= allowed) {
      setup.fail("case error: the quarter-chunk budget is not longer than the budget, so it tests nothing");
      out.push_back(setup);
      return out;
    }
  }

  auto stalled_run = [&](int packet, long stall, bool allow_underflow) {
    RunSpec run;
    run.label = "stall " + std::to_string(stall) + " after packet " + std::to_string(packet);
    run.configs.push_back(cfg);
    FrameSpec frame;
    frame.image = image;
    frame.commit_before = true;
    run.frames.push_back(frame);
    run.sink.mode = SinkPattern::Long;
    run.sink.stall = static_cast<int>(stall);
    run.sink.packets.push_back(packet);
    run.watch_underflow = allow_underflow;
    run.irq_allowed = allow_underflow ? static_cast<uint32_t>(kIrqUnderflow) : 0u;
    RunReport rep = execute_run(run, settings, corpus, seed);
    out.push_back(rep);
    return rep;
  };

  long least_margin = LONG_MAX;
  for (int packet : packets) {
    // probe past any budget
    const RunReport probe = stalled_run(packet, kProbeStall, true);
    if (probe.stall_start < 0) {
      out.back().fail("the link stall never started");
      continue;
    }
    if (probe.underflow_cycle < 0) {
      out.back().fail("no UNDERFLOW within a stall of " + std::to_string(kProbeStall) + " cycles");
      continue;
    }
    long survived = probe.underflow_cycle - probe.stall_start;

    // longest stall without UNDERFLOW
    bool confirmed = false;
    for (int step = 0; step < kConfirmSteps && survived > 0; ++step) {
      const RunReport check = stalled_run(packet, survived, true);
      if (check.underflow_cycle < 0) {
        confirmed = true;
        break;
      }
      --survived;
    }
    if (!confirmed) out.back().fail("UNDERFLOW still rises " + std::to_string(kConfirmSteps) +
                                    " cycles below the probe's stall");

    // stall the budget allows
    const RunReport budget = stalled_run(packet, allowed, false);
    const long margin = survived - allowed;
    least_margin = std::min(least_margin, margin);
    std::printf("MEASURE %s stall after packet %d starting at cycle %ld: UNDERFLOW from cycle %ld, longest stall "
                "without it %ld cycles%s, allowed %ld, margin %ld cycles; the allowed stall %s\n",
                spec.name.c_str(), packet, probe.stall_start, probe.underflow_cycle, survived,
                confirmed ? "" : " (not confirmed)", allowed, margin,
                budget.pass() ? "passes" : "FAILS");

    // stall of the quarter-chunk budget
    if (quarter_allowed > 0) {
      const RunReport past = stalled_run(packet, quarter_allowed, true);
      std::string result = "UNDERFLOW from cycle " + std::to_string(past.underflow_cycle);
      if (past.underflow_cycle < 0) {
        result = "UNDERFLOW clear (FAILS)";
        out.back().fail("a stall of " + std::to_string(quarter_allowed) +
                        " cycles, the quarter-chunk budget, leaves UNDERFLOW clear");
      }
      std::printf("MEASURE %s stall of %ld cycles after packet %d, the quarter-chunk budget: %s\n", spec.name.c_str(),
                  quarter_allowed, packet, result.c_str());
    }
  }
  if (least_margin != LONG_MAX)
    std::printf("MEASURE %s least stall margin %ld cycles over %zu stall positions\n", spec.name.c_str(),
                least_margin, packets.size());
  return out;
}

// RESET IN EVERY PHASE
// rst_n in the middle of each kind of traffic, then an access and a start of
// frame in the first cycle after the release. The frame offered then is
// dropped because reset leaves no valid set, and a frame under a new set must
// come out exactly as the model codes it.
enum class ResetPhase { Idle, Input, Pulse, Output, Derivation, Access };

std::vector<RunReport> reset_phases(const CaseSpec& spec, const Settings& settings, Corpus& corpus, unsigned seed) {
  std::vector<RunReport> out;
  const auto pulse_arg = spec.args.find("pulse");
  const int pulse = pulse_arg == spec.args.end() ? 0 : std::stoi(pulse_arg->second);
  udc::Config cfg = small_config(96, 4, 10, 128);
  cfg.pic_height = 16;
  const udc::Picture pic = make_picture(corpus.image("testsrc2"), cfg.pic_width, cfg.pic_height, cfg.bpc);
  const udc::Picture pic_after = make_picture(corpus.image("noise"), cfg.pic_width, cfg.pic_height, cfg.bpc);
  const size_t beats_per_frame = static_cast<size_t>(cfg.pic_height) * cfg.pic_width / kBeatPix;
  const struct {
    ResetPhase phase;
    const char* label;
  } phases[] = {{ResetPhase::Idle, "reset alone, block idle after a frame"},
                {ResetPhase::Input, "reset during a frame's input"},
                {ResetPhase::Pulse, "short reset during a frame's input"},
                {ResetPhase::Output, "reset with output held by a stalled link"},
                {ResetPhase::Derivation, "reset during a derivation"},
                {ResetPhase::Access, "reset in the access phase of a write"}};
  unsigned variant = 0;
  for (const auto& ph : phases) {
    if ((pulse > 0) != (ph.phase == ResetPhase::Pulse)) continue;
    RunReport rep;
    rep.label = ph.label;
    if (pulse > 0) rep.label += " (" + std::to_string(pulse) + (pulse == 1 ? " cycle)" : " cycles)");
    Env env(settings.plusargs, seed + variant++);
    int seen = 0;
    env.reset(kResetCycles);
    env.tick(2);

    // traffic before the reset
    std::ostringstream before;
    switch (ph.phase) {
      case ResetPhase::Idle:
        program_config(env, cfg, settings.impl, rep);
        push_frame(env, cfg, pic, 0, false);
        if (drain(env, frame_bytes(cfg), rep)) finish_frames(env, {expect(cfg, pic, 0, "testsrc2")}, settings, rep);
        before << "frame of " << env.out_bytes() << " bytes sent and checked";
        break;
      case ResetPhase::Input:
      case ResetPhase::Pulse: {
        program_config(env, cfg, settings.impl, rep);
        push_frame(env, cfg, pic, 0, false);
        const size_t line5 = 5 * beats_per_frame / static_cast<size_t>(cfg.pic_height);
        while (env.input_fire_cycle_of(line5) < 0 && env.cycle() < 100000) env.tick();
        env.tick(7);
        before << env.source_pos() << " of " << beats_per_frame << " input beats taken, " << env.out_bytes()
               << " bytes out";
        break;
      }
      case ResetPhase::Output: {
        program_config(env, cfg, settings.impl, rep);
        SinkPattern stall;
        stall.mode = SinkPattern::Long;
        stall.stall = 1000000;
        stall.packets.push_back(3);
        env.set_sink(stall);
        push_frame(env, cfg, pic, 0, false);
        while (!env.source_idle() && env.cycle() < 100000) env.tick();
        env.tick(200);
        if (env.sink_stall_start() < 0) rep.fail("the link stall never started");
        before << "input complete, " << env.out_packets() << " packets out and the link stalled since cycle "
               << env.sink_stall_start();
        break;
      }
      case ResetPhase::Derivation: {
        write_pending(env, cfg);
        const ApbResult commit = env.apb_write(kRegCommit, 1);
        env.tick(100);
        const uint32_t status = env.apb_read(kRegStatus).data;
        if ((status & kCfgStateMask) != kCfgStateBusy) rep.fail("derivation not busy before the reset: " + hex(status));
        before << "commit at cycle " << commit.access_cycle << ", derivation busy";
        break;
      }
      case ResetPhase::Access:
        env.apb_begin(true, kRegPicSize, 0x00100040u, 0xf);
        env.tick();
        env.apb_enable();
        before << "write of PIC_SIZE in its access phase";
        break;
    }

    // reset
    env.assert_reset();
    const long reset_at = env.cycle();
    env.drop_pending();
    env.clear_outputs();
    env.set_sink(SinkPattern{});
    if (ph.phase == ResetPhase::Pulse) {
      env.apb_abort();
      env.tick(pulse);
    } else {
      env.tick(kResetCycles);
      env.apb_abort();
      env.tick(1);
    }

    // first cycle after the release
    const size_t first_beat = env.queue().size();
    push_frame(env, cfg, pic, 1, false);
    env.release_reset();
    const long release = env.cycle();
    ApbResult first;
    uint32_t expect_data = 0;
    const char* first_what = "";
    switch (ph.phase) {
      case ResetPhase::Idle:
        first = env.apb_read(kRegStatus);
        first_what = "read of STATUS";
        break;
      case ResetPhase::Input:
      case ResetPhase::Pulse:
        first = env.apb_write(kRegIrqEnable, 0x3f);
        first_what = "write of IRQ_ENABLE";
        break;
      case ResetPhase::Output:
        first = env.apb_read(kRegFrameCount);
        first_what = "read of FRAME_COUNT";
        break;
      case ResetPhase::Derivation:
        first = env.apb_write(kRegCommit, 1);
        first_what = "write of COMMIT";
        break;
      case ResetPhase::Access:
        first = env.apb_read(kRegPicSize);
        first_what = "read of PIC_SIZE";
        expect_data = 0x00400400u;
        break;
    }
    if (first.error) rep.fail(std::string("the ") + first_what + " in the first cycle raises pslverr");
    if (first.data != expect_data)
      rep.fail(std::string("the ") + first_what + " in the first cycle returns " + hex(first.data) + ", expected " +
               hex(expect_data));
    if ((ph.phase == ResetPhase::Input || ph.phase == ResetPhase::Pulse) && env.apb_read(kRegIrqEnable).data != 0x3fu)
      rep.fail("IRQ_ENABLE written in the first cycle does not hold its value");

    // a derivation committed in the first cycle runs on the reset values
    if (ph.phase == ResetPhase::Derivation) {
      udc::Config reset_cfg;
      reset_cfg.enable = false;
      udc::Derived drv;
      const udc::Status want = udc::derive(reset_cfg, drv, settings.impl);
      const long end = first.access_cycle + kTderive;
      const uint32_t busy = read_at(env, end - 1, kRegStatus).data;
      const uint32_t done = read_at(env, end + 1, kRegStatus).data;
      expect_status(rep, "E - 1 of the first-cycle commit", busy, {static_cast<int>(kCfgStateBusy), 0, 0});
      expect_status(rep, "E + 1 of the first-cycle commit", done,
                    {want == udc::Status::Ok ? static_cast<int>(kCfgStateValid) : static_cast<int>(kCfgStateError),
                     static_cast<int>(want), want == udc::Status::Ok ? 1 : 0});
      const uint32_t latency = env.apb_read(kRegDrvLatency).data;
      if (want == udc::Status::Ok && latency != udc::derived_registers(drv).latency)
        rep.fail("DRV_LATENCY of the reset values reads " + hex(latency) + ", model " +
                 hex(udc::derived_registers(drv).latency));
    } else {
      const uint32_t status = env.apb_read(kRegStatus).data;
      if (status != 0) rep.fail("STATUS after the reset is " + hex(status) + ", expected 0");
    }
    const uint32_t irq = env.apb_read(kRegIrqStatus).data;
    const uint32_t irq_allowed = ph.phase == ResetPhase::Derivation ? static_cast<uint32_t>(kIrqCfgDone) : 0u;
    if (irq & ~irq_allowed) rep.fail("IRQ_STATUS after the reset is " + hex(irq));
    const uint32_t count = env.apb_read(kRegFrameCount).data;
    if (count != 0) rep.fail("FRAME_COUNT after the reset is " + std::to_string(count));

    // first-cycle frame dropped
    if (!drain(env, 0, rep)) {
      out.push_back(rep);
      continue;
    }
    const long first_taken = env.input_fire_cycle_of(first_beat);
    if (first_taken < 0) rep.fail("the start of frame offered in the first cycle is never taken");
    if (!env.beats().empty()) rep.fail(std::to_string(env.beats().size()) + " output beats for a frame without a valid set");
    for (int c = 0; c < kCores; ++c) {
      const auto& rec = env.rec()[static_cast<size_t>(c)];
      const auto& coded = env.coded()[static_cast<size_t>(c)];
      if (!rec.empty() || !coded.empty())
        rep.fail("core " + std::to_string(c) + " coded " + std::to_string(coded.size()) + " and wrote back " +
                 std::to_string(rec.size()) + " groups after the reset with no valid set, the first at cycle " +
                 std::to_string(!coded.empty() ? coded.front().cycle : rec.front().cycle));
    }
    rep.note("before the reset: " + before.str() + "; rst_n low from cycle " + std::to_string(reset_at) +
             ", released for cycle " + std::to_string(release) + "; the " + first_what + " completed at cycle " +
             std::to_string(first.access_cycle) + " (" + std::to_string(first.wait) +
             " wait), the start of frame offered then was taken at cycle " + std::to_string(first_taken));

    // frame under a new set
    program_config(env, cfg, settings.impl, rep);
    push_frame(env, cfg, pic_after, 2, false);
    if (drain(env, frame_bytes(cfg), rep)) {
      const std::vector<ExpectedFrame> frames = {expect(cfg, pic_after, 2, "noise")};
      finish_frames(env, frames, settings, rep);
      check_statistics(env, frames, rep);
    }
    assertions(env, seen, rep);
    out.push_back(rep);
  }
  return out;
}

}  // namespace

std::vector<RunReport> run_procedure(const CaseSpec& spec, const Settings& settings, Corpus& corpus) {
  std::vector<RunReport> reports;
  if (spec.procedure == "reg_access") reports = reg_access(settings, spec.seed);
  else if (spec.procedure == "cfg_validation") reports = cfg_validation(spec, settings, spec.seed);
  else if (spec.procedure == "reset_first_cycle") reports = reset_first_cycle(settings, corpus, spec.seed);
  else if (spec.procedure == "reg_races") reports = reg_races(settings, corpus, spec.seed);
  else if (spec.procedure == "cfg_derive_sweep") reports = cfg_derive_sweep(spec, settings, corpus, spec.seed);
  else if (spec.procedure == "stall_margin") reports = stall_margin(spec, settings, corpus, spec.seed);
  else if (spec.procedure == "reset_phases") reports = reset_phases(spec, settings, corpus, spec.seed);
  else {
    RunReport r;
    r.fail("unknown procedure " + spec.procedure);
    reports.push_back(r);
  }
  for (const RunReport& r : reports) {
    std::printf("step '%s': %s\n", r.label.c_str(), r.pass() ? "pass" : "FAIL");
    for (const std::string& f : r.failures) std::printf("  fail: %s\n", f.c_str());
    for (const std::string& n : r.notes) std::printf("  note: %s\n", n.c_str());
  }
  std::fflush(stdout);
  return reports;
}

}  // namespace udc_tb
