#include <algorithm>
#include <cstdio>
#include <functional>
#include <random>
#include <sstream>

#include "udc_tb_check.h"
#include "udc_tb_env.h"
#include "udc_tb_run.h"

namespace udc_tb {

namespace {

constexpr int kResetCycles = 8;
constexpr long kDrainLimit = 400000;
constexpr long kTail = 2000;
constexpr int kIrqWatch = 20000;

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
      {kRegRcCtrl, "RC_CTRL", RegInfo::RW, 0x00020002u, 0x00ff1f1fu},
      {kRegQpTable0 + 0, "QP_TABLE0", RegInfo::RW, 0x03020100u, 0x1f1f1f1fu},
      {kRegQpTable0 + 4, "QP_TABLE1", RegInfo::RW, 0x07060504u, 0x1f1f1f1fu},
      {kRegQpTable0 + 8, "QP_TABLE2", RegInfo::RW, 0x0b0a0908u, 0x1f1f1f1fu},
      {kRegQpTable0 + 12, "QP_TABLE3", RegInfo::RW, 0x12100e0cu, 0x1f1f1f1fu},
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

// Ticks one cycle at a time until irq rises; returns the event cycle (the cycle before irq is seen high)
long watch_irq(Env& env, RunReport& rep) {
  for (int i = 0; i < kIrqWatch; ++i) {
    env.tick();
    if (env.irq()) return env.cycle() - 1;
  }
  rep.fail("irq never rose");
  return -1;
}

void tick_until(Env& env, long cycle) {
  while (env.cycle() < cycle) env.tick();
}

// Access whose access phase falls in the given cycle; hook runs before the access phase tick
ApbResult apb_at(Env& env, long cycle, bool write, uint32_t addr, uint32_t data,
                 const std::function<void()>& hook = nullptr) {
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
  const udc::Config cfg = small_config(64, 4, 10, 128);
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
struct RaceConfigs {
  udc::Config a;
  udc::Config b;
  udc::Config bad;
  udc::Picture pic_a;
  udc::Picture pic_b;
};

RaceConfigs race_configs(Corpus& corpus) {
  RaceConfigs rc;
  rc.a = small_config(64, 4, 10, 128);
  rc.b = small_config(32, 4, 8, 160);
  rc.bad = rc.a;
  rc.bad.bpc = 9;
  rc.pic_a = make_picture(corpus.image("testsrc2"), rc.a.pic_width, rc.a.pic_height, rc.a.bpc);
  rc.pic_b = make_picture(corpus.image("smptebars"), rc.b.pic_width, rc.b.pic_height, rc.b.bpc);
  return rc;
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
  auto derived_delay = [&](Env& env) { return env.apb_read(kRegDrvDelay).data; };
  const uint32_t delay_a = udc::derived_registers([&] {
                             udc::Derived d;
                             udc::derive(rc.a, d);
                             return d;
                           }()).delay;
  const uint32_t delay_b = udc::derived_registers([&] {
                             udc::Derived d;
                             udc::derive(rc.b, d);
                             return d;
                           }()).delay;

  // pending writes during and after a derivation leave the snapshot alone
  {
    RunReport rep;
    rep.label = "pending writes during and after a derivation";
    auto env = fresh();
    write_pending(*env, rc.a);
    env->apb_write(kRegCommit, 1);
    write_pending(*env, rc.b);  // while busy
    uint32_t status = wait_not_busy(*env, rep);
    if ((status & kCfgStateMask) != kCfgStateValid) rep.fail("derivation of A not valid: STATUS " + hex(status));
    if (derived_delay(*env) != delay_a) rep.fail("DRV_DELAY not from the committed snapshot");
    write_pending(*env, rc.bad);  // after the valid commit
    write_pending(*env, rc.b);
    env->tick(600);
    status = env->apb_read(kRegStatus).data;
    if ((status & kCfgStateMask) != kCfgStateValid || !(status & kStatusReady))
      rep.fail("pending writes changed STATUS to " + hex(status));
    push_frame(*env, rc.a, rc.pic_a, 0, false);
    if (drain(*env, frame_bytes(rc.a), rep)) {
      env->apb_write(kRegCommit, 1);
      status = wait_not_busy(*env, rep);
      if (derived_delay(*env) != delay_b) rep.fail("second commit did not take the later pending values");
      push_frame(*env, rc.b, rc.pic_b, 1, false);
      if (drain(*env, frame_bytes(rc.a) + frame_bytes(rc.b), rep))
        finish_frames(*env, {expect(rc.a, rc.pic_a, 0, "testsrc2"), expect(rc.b, rc.pic_b, 1, "smptebars")}, settings,
                      rep);
    }
    { int seen = 0; assertions(*env, seen, rep); }
    out.push_back(rep);
  }

  // reference: cycle of the end of the derivation of A, seen through irq
  long commit_cycle = -1;
  long end_delay = -1;
  {
    RunReport rep;
    rep.label = "derivation end reference";
    auto env = fresh();
    env->apb_write(kRegIrqEnable, kIrqCfgDone | kIrqCfgError);
    write_pending(*env, rc.a);
    commit_cycle = env->apb_write(kRegCommit, 1).access_cycle;
    write_pending(*env, rc.bad);
    const long end = watch_irq(*env, rep);
    end_delay = end - commit_cycle;
    rep.note("commit at cycle " + std::to_string(commit_cycle) + ", derivation ends at " + std::to_string(end));
    { int seen = 0; assertions(*env, seen, rep); }
    out.push_back(rep);
  }

  // commit in the cycle a derivation ends, and around it
  if (end_delay > 0) {
    RunReport rep;
    rep.label = "commit against the end of a derivation";
    std::ostringstream outcomes;
    for (int delta = -2; delta <= 2; ++delta) {
      auto env = fresh();
      env->apb_write(kRegIrqEnable, kIrqCfgDone | kIrqCfgError);
      write_pending(*env, rc.a);
      const long c0 = env->apb_write(kRegCommit, 1).access_cycle;
      if (c0 != commit_cycle) rep.fail("commit timing differs from the reference run");
      write_pending(*env, rc.bad);
      const long at = apb_at(*env, c0 + end_delay + delta, true, kRegCommit, 1).access_cycle;
      const uint32_t status = wait_not_busy(*env, rep);
      const uint32_t irq = env->apb_read(kRegIrqStatus).data;
      const bool kept = irq & kIrqCfgDone;
      const bool ready = status & kStatusReady;
      const int code = static_cast<int>((status >> kStatusCodeShift) & 0xf);
      outcomes << " " << (delta >= 0 ? "+" : "") << delta << ":" << (kept ? "kept" : "discarded");
      if (at != c0 + end_delay + delta) rep.fail("commit landed at cycle " + std::to_string(at));
      if (kept != ready)
        rep.fail("delta " + std::to_string(delta) + ": CFG_DONE " + std::to_string(kept) + " but READY " +
                 std::to_string(ready) + " (half-applied derivation)");
      if (code != static_cast<int>(udc::Status::Bpc) || !(irq & kIrqCfgError))
        rep.fail("delta " + std::to_string(delta) + ": the second commit was lost (code " + std::to_string(code) +
                 ", IRQ_STATUS " + hex(irq) + ")");
      const bool expect_kept = delta > 0;
      if (kept != expect_kept)
        rep.fail("delta " + std::to_string(delta) + ": ending derivation " + (kept ? "kept" : "discarded") +
                 ", expected " + (expect_kept ? "kept" : "discarded") + " (CFG_DONE " + std::to_string(kept) +
                 ", READY " + std::to_string(ready) + ", STATUS " + hex(status) + ")");
      int fresh_seen = 0;
      assertions(*env, fresh_seen, rep);
    }
    rep.note("outcome by commit cycle relative to the end of derivation:" + outcomes.str());
    out.push_back(rep);
  }

  // pending write in the cycle a derivation ends
  if (end_delay > 0) {
    RunReport rep;
    rep.label = "pending write against the end of a derivation";
    auto env = fresh();
    env->apb_write(kRegIrqEnable, kIrqCfgDone | kIrqCfgError);
    write_pending(*env, rc.a);
    const long c0 = env->apb_write(kRegCommit, 1).access_cycle;
    write_pending(*env, rc.bad);
    const uint32_t slice_b = config_writes(rc.b)[2].data;
    apb_at(*env, c0 + end_delay, true, kRegSliceSize, slice_b);
    const uint32_t status = wait_not_busy(*env, rep);
    if ((status & kCfgStateMask) != kCfgStateValid) rep.fail("STATUS " + hex(status) + " after the race");
    if (derived_delay(*env) != delay_a) rep.fail("a pending write touched the derivation in flight");
    { int seen = 0; assertions(*env, seen, rep); }
    out.push_back(rep);
  }

  // commit in the cycle of a start of frame: the frame takes the older set
  for (int delta = 0; delta <= 1; ++delta) {
    RunReport rep;
    rep.label = "commit and start of frame, frame " + std::string(delta ? "one cycle later" : "in the same cycle");
    auto env = fresh();
    program_config(*env, rc.a, settings.impl, rep);
    write_pending(*env, rc.b);
    push_frame(*env, rc.a, rc.pic_a, 0, true);
    push_frame(*env, rc.b, rc.pic_b, 1, true);
    const long target = env->cycle() + 8;
    const ApbResult r = apb_at(*env, target, true, kRegCommit, 1, [&]() {
      if (delta == 0) env->open_frame(0);
    });
    if (delta == 1) {
      env->open_frame(0);
      env->tick();
    }
    const long taken = env->input_fire_cycle_of(0);
    if (taken != r.access_cycle + delta)
      rep.fail("start of frame taken at cycle " + std::to_string(taken) + ", commit at " +
               std::to_string(r.access_cycle) + ": alignment failed");
    wait_not_busy(*env, rep);
    // frame 1 follows frame 0 once B is ready
    env->open_frame(1);
    if (drain(*env, frame_bytes(rc.a) + frame_bytes(rc.b), rep))
      finish_frames(*env, {expect(rc.a, rc.pic_a, 0, "testsrc2"), expect(rc.b, rc.pic_b, 1, "smptebars")}, settings,
                    rep);
    { int seen = 0; assertions(*env, seen, rep); }
    out.push_back(rep);
  }

  // end of derivation and start of frame: the new set is ready from the next cycle
  long b_commit = -1;
  long b_delay = -1;
  {
    RunReport rep;
    rep.label = "derivation end reference for B";
    auto env = fresh();
    program_config(*env, rc.a, settings.impl, rep);
    env->apb_write(kRegIrqStatus, 0x3f);
    env->apb_write(kRegIrqEnable, kIrqCfgDone | kIrqCfgError);
    write_pending(*env, rc.b);
    b_commit = env->apb_write(kRegCommit, 1).access_cycle;
    b_delay = watch_irq(*env, rep) - b_commit;
    { int seen = 0; assertions(*env, seen, rep); }
    out.push_back(rep);
  }
  for (int delta = 0; delta <= 1 && b_delay > 0; ++delta) {
    RunReport rep;
    rep.label = "end of derivation and start of frame, frame " + std::string(delta ? "one cycle later" : "in the same cycle");
    auto env = fresh();
    program_config(*env, rc.a, settings.impl, rep);
    env->apb_write(kRegIrqStatus, 0x3f);
    env->apb_write(kRegIrqEnable, kIrqCfgDone | kIrqCfgError);
    write_pending(*env, rc.b);
    const long c0 = env->apb_write(kRegCommit, 1).access_cycle;
    if (c0 != b_commit) rep.fail("commit timing differs from the reference run");
    const bool takes_a = delta == 0;
    const udc::Config& cfg = takes_a ? rc.a : rc.b;
    const udc::Picture& pic = takes_a ? rc.pic_a : rc.pic_b;
    push_frame(*env, cfg, pic, 0, true);
    const long target = c0 + b_delay + delta;
    tick_until(*env, target);
    env->open_frame(0);
    env->tick();
    if (env->input_fire_cycle_of(0) != target)
      rep.fail("start of frame taken at cycle " + std::to_string(env->input_fire_cycle_of(0)) + ", aimed at " +
               std::to_string(target));
    if (drain(*env, frame_bytes(cfg), rep))
      finish_frames(*env, {expect(cfg, pic, 0, takes_a ? "testsrc2" : "smptebars")}, settings, rep);
    { int seen = 0; assertions(*env, seen, rep); }
    out.push_back(rep);
  }

  // W1C clear against a new event on the same bit
  if (end_delay > 0) {
    RunReport rep;
    rep.label = "W1C against a new CFG_DONE";
    std::ostringstream outcomes;
    for (int delta = -1; delta <= 1; ++delta) {
      auto env = fresh();
      env->apb_write(kRegIrqEnable, kIrqCfgDone | kIrqCfgError);
      write_pending(*env, rc.a);
      const long c0 = env->apb_write(kRegCommit, 1).access_cycle;
      write_pending(*env, rc.bad);
      apb_at(*env, c0 + end_delay + delta, true, kRegIrqStatus, kIrqCfgDone);
      env->tick(4);
      const bool set = env->apb_read(kRegIrqStatus).data & kIrqCfgDone;
      const bool expect_set = delta <= 0;
      outcomes << " " << (delta >= 0 ? "+" : "") << delta << ":" << (set ? "set" : "clear");
      if (set != expect_set)
        rep.fail("W1C at delta " + std::to_string(delta) + " leaves CFG_DONE " + (set ? "set" : "clear") + ", expected " +
                 (expect_set ? "set" : "clear"));
      int fresh_seen = 0;
      assertions(*env, fresh_seen, rep);
    }
    rep.note("CFG_DONE after a W1C relative to the event cycle:" + outcomes.str());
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
