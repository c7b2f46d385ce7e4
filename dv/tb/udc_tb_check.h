#pragma once

#include <array>
#include <string>
#include <vector>

#include "udc_tb_env.h"
#include "udc_tb_run.h"

namespace udc_tb {

struct ExpectedFrame {
  int index = 0;  // stimulus frame
  std::string image;
  udc::Config cfg;
  udc::Picture picture;                  // source after padding, bpc bits
  std::vector<std::vector<long>> accept;  // acceptance cycle of every beat [line][beat]
  int latency = -1;                      // D from the registers
  bool has_fault = false;
};

struct CheckOptions {
  bool check_latency = false;
  bool measure_latency = false;
  bool measure_psnr = false;
  double psnr_target = 0;
  BpTargets bp_targets;
  int expect_fullness = 0;
  bool measure_first_groups = false;
  udc::ImplSupports impl;
  std::string out_dir;
  std::string ffmpeg = "ffmpeg";
  std::string tag;
};

// Every output frame against its expectation
void check_output(const std::vector<ExpectedFrame>& expected, const std::vector<OutBeat>& beats,
                  const std::array<std::vector<RecGroup>, kCores>& rec,
                  const std::array<std::vector<CodedRec>, kCores>& coded, const CheckOptions& opt, RunReport& rep);

// FRAME_* and QP_HIST registers against the last frame
void check_statistics(Env& env, const std::vector<ExpectedFrame>& expected, RunReport& rep);

// Position of a stream byte in words a designer can act on
std::string locate_byte(const udc::Config& cfg, const udc::Derived& drv, const udc::EncodeResult& enc, size_t byte,
                        uint8_t rtl, uint8_t model);

// PSNR of two pictures through ffmpeg, infinity when equal; false when ffmpeg fails
bool ffmpeg_psnr(const CheckOptions& opt, const std::string& stem, const udc::Picture& a, const udc::Picture& b,
                 const udc::Config& cfg, double& psnr, std::string& error);

}  // namespace udc_tb
