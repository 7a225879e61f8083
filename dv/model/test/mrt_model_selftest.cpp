// Reference model self-test

#include <array>
#include <cstdio>
#include <sstream>
#include <string>

#include "mrt_loop.h"
#include "mrt_model.h"
#include "mrt_pick.h"
#include "mrt_protect.h"
#include "mrt_registers.h"
#include "mrt_sense.h"
#include "mrt_shed.h"
#include "mrt_ton.h"

namespace {

int failures = 0;
int passes = 0;

void expect(bool good, const std::string& what) {
  std::printf("%s %s\n", good ? "PASS" : "FAIL", what.c_str());
  if (!good) ++failures;
  if (good) ++passes;
}

// Values worked by hand from the interface specification
void on_time_arithmetic() {
  expect(mrt::base_ton(1600, 21333, 3000, 8) == 711, "BASE_TON at 0.8 V, 600 kHz, 12 V is 711 (711.1)");
  expect(mrt::base_ton(3040, 8533, 3000, 8) == 540, "BASE_TON at 1.52 V, 1.5 MHz, 12 V is 540 (540.4)");
  expect(mrt::base_ton(3026, 39347, 3000, 8) == 2481, "BASE_TON at 1.513 V, TSW 39347, 12 V is 2481 (2480.50046)");
  expect(mrt::base_ton(3082, 64766, 2666, 8) == 4680, "BASE_TON at R 3082, TSW 64766, V 2666 is 4680 (4679.50141)");
  expect(mrt::base_ton(3000, 40008, 3000, 8) == 2501, "BASE_TON rounds the tie 2500.5 up to 2501");
  expect(mrt::base_ton(1600, 21333, 500, 8) == mrt::base_ton(1600, 21333, 1024, 8), "BASE_TON uses the 1024 floor on Vin");
  expect(mrt::base_ton(1000, 8533, 3000, 20) == 320, "BASE_TON clamps at MIN_ON x 16");
  expect(mrt::base_ton(4095, 65535, 1024, 8) == 8191, "BASE_TON clamps at 8191");

  const auto fine = mrt::phase_on_time(711, 0, 0, 8, true);
  expect(fine.count == 44 && fine.tap == 7, "fine 711 gives C=44 k=7");
  const auto offset = mrt::phase_on_time(711, -3, 5, 8, true);
  expect(offset.fine_lsb == 703 && offset.count == 43 && offset.tap == 15, "fine 711 - 3 - 5 gives 703, C=43 k=15");
  expect(mrt::phase_on_time(711, 0, 9, 8, false).count == 44, "coarse ignores the offset and rounds 711 to 44");
  expect(mrt::phase_on_time(712, 0, 0, 8, false).count == 45, "coarse rounds 712 up to 45");
  expect(mrt::phase_on_time(8191, 0, 0, 8, false).count == 511, "coarse count stops at 511");
  expect(mrt::phase_on_time(100, -31, 31, 8, true).fine_lsb == 128, "fine clamps at MIN_ON x 16");
  expect(mrt::balance_value(0x3F) == -1 && mrt::balance_value(0x1F) == 31, "balance sign extension");

  double error = 0.0;
  expect(mrt::base_ton_meets_formula(711, 1600, 21333, 3000, 8, &error) && error < 0.0,
         "711 is within half an LSB of 711.1");
  expect(!mrt::base_ton_meets_formula(712, 1600, 21333, 3000, 8), "712 is not");
  expect(mrt::base_ton_meets_formula(2481, 3026, 39347, 3000, 8), "2481 is within half an LSB of 2480.50046");
  expect(!mrt::base_ton_meets_formula(2480, 3026, 39347, 3000, 8), "2480 is not");
  expect(mrt::base_ton_meets_formula(2500, 3000, 40008, 3000, 8) &&
             mrt::base_ton_meets_formula(2501, 3000, 40008, 3000, 8),
         "both neighbours of the tie 2500.5 are within half an LSB of it");

  const auto edges = mrt::pulse_edges(100, 44, true, 20);
  expect(edges.count_edge == 144 && edges.clear == 146 && edges.done == 148 && edges.earliest_next == 168,
         "fine pulse edges S+C, S+C+2, S+C+4 and the off-time");
  const auto coarse_edges = mrt::pulse_edges(100, 44, false, 2);
  expect(coarse_edges.clear == 144 && coarse_edges.earliest_next == 152, "coarse pulse clears at S+C, off-time floor 4");

  mrt::ValueHistory history;
  history.record(10, 5);
  history.record(20, 6);
  history.record(30, 7);
  expect(history.in_window(15, 25) == std::set<uint32_t>({5, 6}), "window holds the value in force and changes in it");
}

// PID with KP 256, KI 8, KD 0 on e = 100, all worked by hand
void loop_arithmetic() {
  mrt::LoopModel loop;
  mrt::LoopConfig config;
  mrt::LoopCycle cycle;
  cycle.running = true;
  cycle.regulate = true;
  config.kp = 256;
  config.ki = 8;
  config.boost_enable = false;

  cycle.sample_valid = true;
  cycle.sample = 100;
  loop.step(config, cycle);
  cycle.sample_valid = false;
  loop.step(config, cycle);
  loop.step(config, cycle);
  expect(loop.u() == 103, "u = (256 x 100 + 8 x 100) >> 8 = 103 three edges after the sample");
  expect(loop.integrator() == 800, "integrator takes KI x e = 800");

  cycle.sample_valid = true;
  loop.step(config, cycle);
  cycle.sample_valid = false;
  loop.step(config, cycle);
  loop.step(config, cycle);
  expect(loop.u() == 106, "second sample: (25600 + 800 + 800) >> 8 = 106");

  cycle.running = false;
  loop.step(config, cycle);
  expect(loop.u() == 0 && loop.integrator() == 0, "not running clears u and the integrator");
  loop.step(config, cycle);
  expect(loop.ramp() == -40, "not running holds the ramp at the floor");
}

// u far above the restarted ramp: a trigger at every third edge
void trigger_hold_off() {
  mrt::LoopModel loop;
  mrt::LoopConfig config;
  config.kp = 256;
  config.ki = 0;
  config.boost_enable = false;
  mrt::LoopCycle cycle;
  cycle.running = true;
  cycle.regulate = true;
  cycle.sample_valid = true;
  cycle.sample = 500;
  loop.step(config, cycle);
  cycle.sample_valid = false;
  loop.step(config, cycle);
  loop.step(config, cycle);
  expect(loop.u() == 500, "u = 256 x 500 >> 8 = 500");
  std::string pattern;
  for (int edge = 0; edge < 12; ++edge) pattern += loop.step(config, cycle) ? 'T' : '.';
  const size_t first = pattern.find('T');
  const bool every_third = first < 3 && pattern.substr(first, 9) == "T..T..T..";
  expect(every_third, "triggers follow every third edge while u stays above the ramp (" + pattern + ")");

  cycle.running = false;
  expect(!loop.step(config, cycle), "no trigger while the rail is not running");
}

// Boost sets above ON and is cleared outside REGULATE; the setting sample still integrates
void boost_rules() {
  mrt::LoopModel loop;
  mrt::LoopConfig config;
  config.kp = 0;
  config.ki = 256;
  mrt::LoopCycle cycle;
  cycle.running = true;
  cycle.regulate = true;
  cycle.sample_valid = true;
  cycle.sample = 150;
  loop.step(config, cycle);
  expect(loop.boost(), "e = 150 above ON 100 sets boost at the next edge");
  cycle.sample_valid = false;
  loop.step(config, cycle);
  loop.step(config, cycle);
  expect(loop.integrator() == 150 * 256, "the sample that sets boost still adds KI x e");
  cycle.sample_valid = true;
  loop.step(config, cycle);
  cycle.sample_valid = false;
  loop.step(config, cycle);
  loop.step(config, cycle);
  expect(loop.integrator() == 150 * 256, "the next sample is frozen out of the integrator");
  cycle.regulate = false;
  loop.step(config, cycle);
  expect(!loop.boost(), "boost clears at the first edge outside REGULATE");
}

// A sample below -ON disarms boost, and (SETTLE + 4) x 16 samples in a row
// within the smaller of ON and OFF with boost low arm it again. The stages
// are held off so that no trigger saturates the loop.
void boost_arming() {
  mrt::LoopModel loop;
  mrt::LoopConfig config;
  config.boost_on = 20;
  config.boost_off = 10;
  config.boost_settle = 1;
  mrt::LoopCycle cycle;
  cycle.running = false;
  cycle.regulate = true;
  cycle.sample_valid = true;
  auto sample = [&](int error) {
    cycle.sample = error;
    loop.step(config, cycle);
  };

  // Set, clear below OFF and set again with no overshoot between
  sample(30);
  expect(loop.boost() && loop.boost_armed(), "e = 30 above ON 20 sets boost");
  sample(5);
  expect(!loop.boost() && loop.boost_armed(), "e = 5 below OFF 10 clears boost and leaves it armed");
  sample(25);
  expect(loop.boost(), "e = 25 sets boost again, since no sample fell below -ON");
  sample(-20);
  expect(!loop.boost() && loop.boost_armed(), "e = -20 clears boost and leaves it armed");

  // An overshoot past -ON disarms it, and a dip then leaves it low
  sample(-21);
  expect(!loop.boost() && !loop.boost_armed(), "e = -21 below -ON disarms boost");
  sample(40);
  expect(!loop.boost(), "e = 40 above ON does not set a disarmed boost");

  // A run broken outside the band
  for (int index = 0; index < 79; ++index) sample(index % 2 ? 10 : -10);
  expect(!loop.boost_armed(), "79 samples at +-OFF leave boost disarmed with SETTLE 1 (80 needed)");
  sample(11);
  for (int index = 0; index < 79; ++index) sample(0);
  expect(!loop.boost_armed(), "e = 11 outside the band restarts the run");

  // The 80th sample of the run arms it, and the next dip sets boost again
  sample(-3);
  expect(loop.boost_armed(), "the 80th sample in a row within OFF arms boost");
  sample(21);
  expect(loop.boost(), "e = 21 above ON sets the armed boost");

  // The run starts only once boost is low
  config.boost_settle = 0;
  sample(-25);
  for (int index = 0; index < 63; ++index) sample(0);
  expect(!loop.boost() && !loop.boost_armed(), "63 samples after the clearing sample leave boost disarmed");
  sample(0);
  expect(loop.boost_armed(), "the 64th sample with boost low arms it with SETTLE 0");

  // The band is the smaller of ON and OFF
  config.boost_on = 10;
  config.boost_off = 30;
  sample(-11);
  for (int index = 0; index < 63; ++index) sample(10);
  sample(11);
  expect(!loop.boost_armed(), "with OFF 30 above ON 10, e = 11 lies outside the band and restarts the run");
  for (int index = 0; index < 64; ++index) sample(-10);
  expect(loop.boost_armed(), "64 samples at -10 arm boost again");
  sample(20);
  expect(loop.boost(), "e = 20 above ON 10 sets boost although it is below OFF 30");
}

// A sample of 500 registered at edge 0 gives u = 500 at edge 3. The ramp is
// at its floor of -40 by then, so triggers follow at edges 3, 6, 9 and 12,
// cycle 6 is the first with triggers at edges t and t-3, and edge 7 disarms boost.
void boost_saturation() {
  mrt::LoopConfig config;
  config.kp = 256;
  config.ki = 0;
  config.boost_on = 600;
  config.boost_off = 300;
  mrt::LoopCycle cycle;
  cycle.running = true;
  cycle.regulate = true;
  auto run_to = [&](mrt::LoopModel& loop, int last, std::string* pattern) {
    int disarm_edge = -1;
    for (int edge = 1; edge <= last; ++edge) {
      cycle.sample_valid = edge == 1;
      cycle.sample = 500;
      const bool trigger = loop.step(config, cycle);
      if (pattern != nullptr) *pattern += trigger ? 'T' : '.';
      if (!loop.boost_armed() && disarm_edge < 0) disarm_edge = edge;
    }
    return disarm_edge;
  };
  mrt::LoopModel loop;
  std::string pattern = ".";
  const int disarm_edge = run_to(loop, 12, &pattern);
  expect(pattern == "...T..T..T..T", "triggers at edges 3, 6, 9 and 12 (" + pattern + ")");
  expect(disarm_edge == 7, "edge 7, after the saturated cycle 6, disarms boost (edge " + std::to_string(disarm_edge) +
                               ")");

  // A sample above ON registered at edge 6, a saturated cycle, does not set boost
  mrt::LoopModel again;
  run_to(again, 5, nullptr);
  expect(again.boost_armed() && !again.saturated(), "cycle 5 is not saturated and boost is still armed");
  mrt::LoopModel third;
  run_to(third, 6, nullptr);
  expect(third.saturated() && third.boost_armed(), "cycle 6 is saturated, and boost stays armed until edge 7");
  cycle.sample_valid = true;
  cycle.sample = 700;
  third.step(config, cycle);
  expect(!third.boost() && !third.boost_armed(),
         "e = 700 above ON in saturated cycle 6 sets no boost, and edge 7 disarms it");

  // A settled error arms it again after 64 samples with SETTLE 0
  cycle.running = false;
  cycle.sample = 0;
  for (int index = 0; index < 63; ++index) third.step(config, cycle);
  expect(!third.boost_armed(), "63 samples at 0 with no trigger leave boost disarmed");
  third.step(config, cycle);
  expect(third.boost_armed(), "the 64th arms it");
}

// The same trigger pattern outside REGULATE, as in soft-start, saturates
// nothing: boost stays armed through edge 12
void boost_saturation_softstart() {
  mrt::LoopConfig config;
  config.kp = 256;
  config.ki = 0;
  config.boost_on = 600;
  config.boost_off = 300;
  mrt::LoopCycle cycle;
  cycle.running = true;
  cycle.regulate = false;
  mrt::LoopModel loop;
  std::string pattern = ".";
  bool stayed_armed = true;
  for (int edge = 1; edge <= 12; ++edge) {
    cycle.sample_valid = edge == 1;
    cycle.sample = 500;
    pattern += loop.step(config, cycle) ? 'T' : '.';
    stayed_armed = stayed_armed && loop.boost_armed();
  }
  expect(pattern == "...T..T..T..T", "triggers at edges 3, 6, 9 and 12 outside REGULATE (" + pattern + ")");
  expect(stayed_armed, "triggers at t and t-3 outside REGULATE leave boost armed");

  // The rail enters REGULATE in cycle 12, a cycle with triggers at edges 12 and 9
  cycle.regulate = true;
  loop.step(config, cycle);
  expect(!loop.boost_armed(), "cycle 12 in REGULATE is saturated and edge 13 disarms boost");
}

// With ON 100 and OFF 60 a sample of 150 sets boost and registers L = 250.
// Samples under boost up to 250 keep it armed, 251 disarms it, and boost
// itself stays high until a sample falls below OFF. The stages are held off
// so that no trigger saturates the loop.
void boost_rise_limit() {
  mrt::LoopModel loop;
  mrt::LoopConfig config;
  config.boost_on = 100;
  config.boost_off = 60;
  mrt::LoopCycle cycle;
  cycle.running = false;
  cycle.regulate = true;
  cycle.sample_valid = true;
  auto sample = [&](int error) {
    cycle.sample = error;
    loop.step(config, cycle);
  };

  // Set and hold under the limit
  sample(150);
  expect(loop.boost() && loop.boost_armed() && loop.boost_rise_limit() == 250,
         "e = 150 sets boost and registers L = 250 (L " + std::to_string(loop.boost_rise_limit()) + ")");
  sample(250);
  expect(loop.boost() && loop.boost_armed(), "e = 250, not above L, leaves boost armed");

  // The limit does not follow later samples
  sample(120);
  expect(loop.boost_rise_limit() == 250, "a sample under boost keeps L at 250");
  sample(251);
  expect(loop.boost() && !loop.boost_armed(), "e = 251 above L under boost disarms it, and boost stays high");
  sample(59);
  expect(!loop.boost() && !loop.boost_armed(), "e = 59 below OFF clears boost, still disarmed");
  sample(300);
  expect(!loop.boost(), "e = 300 does not set a disarmed boost");

  // Rearm, then a new boost registers its own limit
  for (int index = 0; index < 64; ++index) sample(0);
  expect(loop.boost_armed(), "64 samples at 0 arm boost again");
  sample(101);
  expect(loop.boost() && loop.boost_rise_limit() == 201, "e = 101 sets boost with L = 201");
  sample(202);
  expect(!loop.boost_armed(), "e = 202 above the new L disarms boost");

  // The limit takes ON of the setting edge
  sample(0);
  expect(!loop.boost(), "e = 0 below OFF clears boost");
  for (int index = 0; index < 64; ++index) sample(0);
  expect(loop.boost_armed(), "64 samples at 0 arm boost once more");
  sample(400);
  expect(loop.boost() && loop.boost_armed() && loop.boost_rise_limit() == 500,
         "e = 400 sets boost with L = 500 from a sample with boost low");
  config.boost_on = 300;
  sample(500);
  expect(loop.boost_armed() && loop.boost_rise_limit() == 500,
         "raising ON to 300 leaves L at 500, and e = 500 keeps boost armed");
  sample(501);
  expect(!loop.boost_armed(), "e = 501 disarms boost");
}

// One start per phase per boost episode, then starts on request only
void boost_picks() {
  mrt::PhasePicker picker;
  mrt::Pick pick = picker.pick({0x0F, false, true});
  expect(pick.phases == 0x0F && pick.flagged, "first boost cycle starts every pickable phase without a request");
  picker.advance(true, pick.phases);
  expect(picker.rotation() == 3 && picker.flags() == 0xF0, "the last start in rotation order, phase 3, sets the rotation");

  pick = picker.pick({0x0F, false, true});
  expect(pick.phases == 0, "phases started under the same boost are not started again without a request");
  picker.advance(true, 0);
  pick = picker.pick({0x03, true, true});
  expect(pick.phases == 0x01 && !pick.flagged, "a request with no flagged phase pickable takes phase 0 after phase 3");
  picker.advance(true, pick.phases);
  expect(picker.rotation() == 0 && picker.flags() == 0xF0, "the request start moves the rotation to phase 0");
  pick = picker.pick({0x00, true, true});
  expect(pick.phases == 0 && !pick.flagged, "a request with nothing pickable under boost starts nothing");

  pick = picker.pick({0x31, true, true});
  expect(pick.phases == 0x30 && pick.flagged, "flagged phases 4 and 5 serve the request and phase 0 is passed over");
  picker.advance(true, pick.phases);
  expect(picker.rotation() == 5 && picker.flags() == 0xC0, "phase 5 sets the rotation, phases 6 and 7 keep their flags");
  pick = picker.pick({0xC1, false, true});
  expect(pick.phases == 0xC0, "phases 6 and 7 start once pickable, still in the same boost");
  picker.advance(true, pick.phases);
  expect(picker.rotation() == 7 && picker.flags() == 0x00, "every flag is spent");

  picker.advance(false, 0);
  expect(picker.flags() == 0xFF, "flags re-arm at the edge after a cycle without boost");
  pick = picker.pick({0x0F, false, false});
  expect(pick.phases == 0, "no start without boost and without a request");
  pick = picker.pick({0x0F, true, false});
  expect(pick.phases == 0x01 && !pick.flagged, "without boost a request takes the first pickable phase after phase 7");
  picker.advance(false, pick.phases);
  expect(picker.flags() == 0xFF, "a start without boost spends no flag");
  pick = picker.pick({0x0F, false, true});
  expect(pick.phases == 0x0F && pick.flagged, "the next boost starts phases 0 to 3 again");

  mrt::PhasePicker wrap;
  wrap.advance(false, 0x20);
  wrap.advance(true, 0x41);
  expect(wrap.rotation() == 0 && wrap.flags() == 0xBE, "from phase 5, starts of phases 6 and 0 leave the rotation at 0");
}

// The sample of the last held cycle releases the hold but does not integrate
void release_sample() {
  mrt::LoopModel loop;
  mrt::LoopConfig config;
  config.kp = 256;
  config.ki = 256;
  config.boost_enable = false;
  mrt::LoopCycle cycle;
  cycle.regulate = false;
  cycle.running = false;
  cycle.sample_valid = true;
  cycle.sample = 3;
  loop.step(config, cycle);
  cycle.sample_valid = false;
  cycle.running = true;
  loop.step(config, cycle);
  loop.step(config, cycle);
  expect(loop.integrator() == 0 && loop.u() == 3, "held sample: u = 256 x 3 >> 8 = 3, nothing integrated");
  cycle.sample_valid = true;
  loop.step(config, cycle);
  cycle.sample_valid = false;
  loop.step(config, cycle);
  loop.step(config, cycle);
  expect(loop.integrator() == 3 * 256 && loop.u() == 6, "next sample integrates: u = (768 + 768) >> 8 = 6");
}

// One set, worked by hand: phase 0 at +100 codes, the others at zero, eight active
void current_sense() {
  mrt::SenseModel sense;
  mrt::SenseConfig config;
  config.offset.fill(128);
  config.gain.fill(2048);
  config.filter = 0;
  config.share_gain = 16;
  config.share_clamp = 8;
  std::array<uint32_t, mrt::kNumPhases> samples;
  samples.fill(128);
  samples[0] = 228;
  expect(sense.offer(100, samples, 0xFF, config), "the first set is accepted");
  expect(sense.filtered(0) == 100 && sense.filtered(1) == 0, "FILTER 0 passes I = (100 x 2048) >> 11 = 100");
  expect(sense.total() == 100, "total over the active phases is 100");
  expect(sense.balance_at(0, 100 + 21) == -1, "S(0) = 16 x (12 - 100) = -1408 gives B(0) = -1 at v + 21");
  expect(sense.balance_at(0, 100 + 20) == 0, "B(0) is still 0 at v + 20");
  expect(sense.balance_at(1, 100 + 22) == 0, "S(1) = 16 x 12 = 192 gives B(1) = 0");
  expect(!sense.offer(126, samples, 0xFF, config), "a set 26 cycles after the last is ignored");
  config.oc_phase_limit = 99;
  expect(sense.offer(127, samples, 0xFF, config), "a set 27 cycles after the last is accepted");
  for (uint64_t edge = 127; edge <= 127 + 12; ++edge) sense.settle(edge, config);
  expect(sense.over_limit_before(127 + 4 + 1) == 0x01, "phase 0 over its limit from cycle v + 4, not pickable after");
  expect(sense.over_limit_before(127 + 4) == 0x00, "and not before");

  mrt::SenseModel slow;
  config.filter = 6;
  slow.offer(0, samples, 0xFF, config);
  expect(slow.filtered(0) == 1, "FILTER 6: (100 << 15) >> 6 = 51200, F = 1");

  // Valley limit at its reset value of 25.0 A, below the 40.0 A phase limit
  mrt::SenseModel valley;
  mrt::SenseConfig limits;
  limits.offset.fill(128);
  limits.gain.fill(2048);
  std::array<uint32_t, mrt::kNumPhases> valley_samples;
  valley_samples.fill(128);
  valley_samples[2] = 128 + 251;
  valley_samples[5] = 128 + 250;
  valley.offer(1000, valley_samples, 0xFF, limits);
  for (uint64_t edge = 1000; edge <= 1000 + 12; ++edge) valley.settle(edge, limits);
  expect(valley.valley_before(1000 + 4 + 2 + 1) == 0x04, "phase 2 at 25.1 A is over LIMIT 250 from edge v + 4 + 2");
  expect(valley.valley_before(1000 + 4 + 2) == 0x00, "its valley flag is not yet seen in cycle v + 6");
  expect(valley.valley_before(1000 + 20) == 0x04, "phase 5 at exactly 25.0 A is not over LIMIT 250");
  expect(valley.over_limit_before(1000 + 20) == 0x00, "neither phase is over OC_PHASE_CFG.LIMIT 400");
  expect(valley.held_before(1000 + 20) == 0x04, "the valley flag alone makes phase 2 not pickable");
  limits.valley_enable = false;
  valley.offer(1030, valley_samples, 0xFF, limits);
  for (uint64_t edge = 1030; edge <= 1030 + 12; ++edge) valley.settle(edge, limits);
  expect(valley.valley_before(1030 + 4 + 2 + 1) == 0x00, "ILIM_CFG.EN at 0 clears the flag at the next set");
  limits.valley_enable = true;
  limits.valley_limit = 0;
  valley_samples[2] = 128;
  valley.offer(1060, valley_samples, 0xFF, limits);
  for (uint64_t edge = 1060; edge <= 1060 + 12; ++edge) valley.settle(edge, limits);
  expect(valley.valley_before(1060 + 4 + 5 + 1) == 0x20 && valley.held_before(1060 + 4 + 7 + 1) == 0x20,
         "with LIMIT 0 only phase 5, above 0 A, is flagged, at edge v + 4 + 5");

  // LIMIT lowered to 0 at edge 1096, after the set of cycle 1090, counts from the flag of phase 3 at 1097
  limits.valley_limit = 250;
  valley_samples.fill(129);
  valley.offer(1090, valley_samples, 0xFF, limits);
  for (uint64_t edge = 1090; edge <= 1096; ++edge) valley.settle(edge, limits);
  limits.valley_limit = 0;
  for (uint64_t edge = 1097; edge <= 1102; ++edge) valley.settle(edge, limits);
  expect(valley.valley_before(1090 + 20) == 0xF8, "phases 3 to 7 are judged against the lowered limit, 0 to 2 not");
}

// Eight phases at 100 A, then at 0 A from cycle 10100, with DWELL_US 30 shed
// phase 7 at cycle 20000; a cancel
// at cycle 21000 may bring it back, and a second shed comes at fall_again
struct ShedScript {
  bool cancel = true;
  uint64_t rise = 22000;
  uint64_t fall_again = 0;
  uint64_t until = 34000;
};

mrt::Check run_shed_script(const ShedScript& script) {
  mrt::ShedWatch watch;
  mrt::ShedConfig config;
  config.enable = true;
  config.dwell_us = 30;
  mrt::Check decisions("shed_decision");
  uint32_t active = 0xFF;
  for (uint64_t cycle = 10000; cycle <= script.until; ++cycle) {
    uint32_t next = active;
    if (cycle == 20000) next = 0x7F;
    if (cycle == script.rise) next = 0xFF;
    if (cycle == script.fall_again) next = 0x7F;
    mrt::ShedCycle now;
    now.cycle = cycle;
    now.tick_known = true;
    now.tick = cycle % 400 == 0;
    now.cancel = script.cancel && cycle == 21000;
    now.total = cycle < 10100 ? 1000 : 0;
    now.active = active;
    now.active_next = next;
    watch.step(now, config, decisions);
    active = next;
  }
  return decisions;
}

void shed_cancel() {
  const mrt::Check returned = run_shed_script({});
  expect(returned.scored() == 2 && returned.misses() == 0, "phase 7 shed after the dwell returns after a cancel");
  ShedScript no_cancel;
  no_cancel.cancel = false;
  const mrt::Check unasked = run_shed_script(no_cancel);
  expect(unasked.misses() == 1, "without the cancel the same return at 0 A is a miss");
  ShedScript stays_out;
  stays_out.rise = 0;
  expect(run_shed_script(stays_out).misses() == 1, "a phase still out 12000 cycles after the cancel is a miss");

  // The dwell counts again from the cancel, and 19 ticks plus the drain
  // allowance of 11 us reach 30 us at the tick of cycle 28400
  ShedScript early;
  early.fall_again = 28000;
  expect(run_shed_script(early).misses() == 1, "a second shed 17 ticks after the cancel is a miss");
  ShedScript late;
  late.fall_again = 29000;
  const mrt::Check again = run_shed_script(late);
  expect(again.scored() == 3 && again.misses() == 0, "a second shed 20 ticks after the cancel is due");
}

// Cycles from..to of the rail in one state; returns the first event and its cycle
struct ProtectRun {
  mrt::ProtectEvent event;
  uint64_t cycle = 0;
};

ProtectRun run_protect(mrt::ProtectionModel& model, const mrt::ProtectConfig& config, uint64_t from, uint64_t to,
                       bool regulate) {
  for (uint64_t cycle = from; cycle <= to; ++cycle) {
    mrt::ProtectCycle now;
    now.cycle = cycle;
    now.regulate = regulate;
    now.tick_known = true;
    now.tick = cycle % 400 == 0;
    model.settle(cycle, config);
    mrt::ProtectEvent event = model.step(now, config);
    if (event.kind != mrt::ProtectEvent::kNone) return {event, cycle};
  }
  return {};
}

// The example of the Protection section: OV_CFG.COUNT 2, shutdown, samples registered at edges 1000 and 1016
void protection() {
  mrt::ProtectConfig config;
  config.ov_count = 2;
  config.ov_threshold = 60;
  config.ov_response = mrt::Response::kShutdown;
  config.wait_us = 2;
  config.restart_max = 1;
  mrt::ProtectionModel model;
  model.error_sample(1001, -61, config);
  ProtectRun run = run_protect(model, config, 990, 1016, true);
  expect(run.event.kind == mrt::ProtectEvent::kNone, "one sample below -THRESHOLD with COUNT 2 takes no response");
  model.error_sample(1017, -70, config);
  run = run_protect(model, config, 1017, 1100, true);
  expect(run.cycle == 1017 && run.event.state == mrt::FaultState::kFaultOff,
         "the count reaches 2 at edge 1017, which is F, and FAULT_OFF applies from edge 1018");
  const bool entry = run.event.entries.size() == 1 && run.event.entries[0].cause == 9 &&
                     run.event.entries[0].index == 0 && run.event.entries[0].action == mrt::kActionShutdown &&
                     run.event.entries[0].repeats == 1 && run.event.entries[0].raised == 1017;
  expect(entry, "the entry is cause 9, index 0, action shutdown, repeat 1, raised in cycle 1017");
  expect(model.restarts() == 1 && model.restart_history().at(1018) == 1 && model.restart_history().at(1017) == 0,
         "the shutdown counts as a restart from edge 1018");

  // Ticks in cycles 1200 and 1600 count from the edges after them, and a sample clears the flag at edge 1501
  model.error_sample(1501, 0, config);
  run = run_protect(model, config, 1018, 3000, false);
  expect(run.event.kind == mrt::ProtectEvent::kRestart && run.cycle == 1601,
         "with WAIT_US 2 and the flag clear from 1501, SOFTSTART follows at edge 1602 (last wait cycle " +
             std::to_string(run.cycle) + ")");

  // The second shutdown finds the counter at MAX 1 and latches
  model.error_sample(1700, -70, config);
  model.error_sample(1716, -70, config);
  run = run_protect(model, config, 1602, 1800, true);
  const bool latched = run.cycle == 1716 && run.event.state == mrt::FaultState::kLatched && run.event.at_bound &&
                       run.event.entries.size() == 2 && run.event.entries[0].action == mrt::kActionLatch &&
                       run.event.entries[1].cause == 14 && run.event.entries[1].index == 0 &&
                       run.event.entries[1].action == mrt::kActionLatch && run.event.entries[1].repeats == 1;
  expect(latched, "a shutdown at the bound latches and logs cause 9 with action latch, then cause 14");

  // A flag that stays high holds FAULT_OFF past WAIT_US
  mrt::ProtectionModel held;
  held.error_sample(1001, -61, config);
  held.error_sample(1017, -61, config);
  run_protect(held, config, 1017, 1017, true);
  held.error_sample(2001, 0, config);
  run = run_protect(held, config, 1018, 3000, false);
  expect(run.event.kind == mrt::ProtectEvent::kRestart && run.cycle == 2001,
         "a flag clear only from edge 2001 holds FAULT_OFF until edge 2002 (last wait cycle " +
             std::to_string(run.cycle) + ")");

  // Hiccup waits for the ticks alone
  mrt::ProtectionModel hiccup;
  config.ov_response = mrt::Response::kHiccup;
  hiccup.error_sample(1001, -61, config);
  hiccup.error_sample(1017, -61, config);
  run = run_protect(hiccup, config, 1017, 1017, true);
  expect(run.event.state == mrt::FaultState::kHiccupWait, "the hiccup response enters HICCUP_WAIT");
  run = run_protect(hiccup, config, 1018, 3000, false);
  expect(run.event.kind == mrt::ProtectEvent::kRestart && run.cycle == 1601,
         "HICCUP_WAIT leaves at edge 1602 with the flag still high");

  // Undervoltage counts only in REGULATE, and log only changes no state
  mrt::ProtectionModel log;
  config.uv_count = 1;
  config.uv_response = mrt::Response::kLog;
  log.error_sample(1001, 300, config);
  mrt::ProtectCycle softstart;
  softstart.cycle = 1001;
  softstart.softstart = true;
  expect(log.step(softstart, config).kind == mrt::ProtectEvent::kNone, "undervoltage does not count in SOFTSTART");
  run = run_protect(log, config, 1002, 1002, true);
  expect(run.event.kind == mrt::ProtectEvent::kResponse && run.event.state == mrt::FaultState::kNone &&
             run.event.entries.size() == 1 && run.event.entries[0].cause == 10 &&
             run.event.entries[0].action == mrt::kActionLogged,
         "undervoltage rises in the first REGULATE cycle and is logged with action logged");

  // Over-temperature from CALIBRATE rises in the first SOFTSTART cycle, hold on
  mrt::ProtectionModel calibrated;
  calibrated.temperature_sample(500, config.ot_limit + 1, config);
  run = run_protect(calibrated, config, 500, 899, false);
  expect(run.event.kind == mrt::ProtectEvent::kNone, "over-temperature does not count in CALIBRATE");
  mrt::ProtectCycle first;
  first.cycle = 900;
  first.softstart = true;
  first.hold = true;
  first.tick_known = true;
  calibrated.settle(900, config);
  const mrt::ProtectEvent answered = calibrated.step(first, config);
  expect(answered.kind == mrt::ProtectEvent::kResponse && answered.state == mrt::FaultState::kFaultOff &&
             answered.entries.size() == 1 && answered.entries[0].cause == 13 && answered.entries[0].index == 0 &&
             answered.entries[0].action == mrt::kActionShutdown && answered.entries[0].raised == 900,
         "over-temperature present at the SOFTSTART entry in cycle 900 rises there and shuts down");
  expect(calibrated.restarts() == 1 && calibrated.restart_history().at(901) == 1 && calibrated.restart_history().at(900) == 0,
         "the shutdown at the SOFTSTART entry counts as a restart from edge 901");

  // Per-phase overcurrent: phases 3 and 5 over 40.0 A, COUNT 2, sets accepted in cycles 100 and 130
  mrt::ProtectionModel current;
  config.oc_phase_count = 2;
  config.oc_phase_response = mrt::Response::kLatch;
  std::array<int, mrt::kNumPhases> amps{};
  amps[3] = 401;
  amps[5] = 401;
  current.sense_set(100, amps);
  current.sense_set(130, amps);
  run = run_protect(current, config, 100, 200, true);
  expect(run.cycle == 130 + 4 + 3 && run.event.entries.size() == 1 && run.event.entries[0].cause == 11 &&
             run.event.entries[0].index == 3 && run.event.state == mrt::FaultState::kLatched,
         "phase 3 completes the count at v + 4 + 3, so ps_en falls from v + 6 + 3, logged with index 3");

  // Total overcurrent of 50.0 A against a limit lowered from 300.0 A to 25.0 A
  // at edge 1010, after the set of cycle 1000 was accepted but before its
  // total registers at v + 12, with COUNT 1 and shutdown
  mrt::ProtectionModel total;
  config.oc_total_count = 1;
  config.oc_total_response = mrt::Response::kShutdown;
  config.oc_total_limit = 3000;
  amps.fill(0);
  amps[0] = 500;
  config.oc_phase_limit = 4095;
  total.sense_set(1000, amps);
  run = run_protect(total, config, 1000, 1009, true);
  config.oc_total_limit = 250;
  run = run_protect(total, config, 1010, 1100, true);
  expect(run.cycle == 1012 && run.event.entries.size() == 1 && run.event.entries[0].cause == 12 &&
             run.event.state == mrt::FaultState::kFaultOff,
         "the total of the set of cycle 1000 is judged at v + 12 against the limit in force then");
}

void register_file() {
  mrt::RegisterFile registers;
  expect(registers.write(mrt::reg::kStatus, 1, 0xF), "write to a read-only register is an error");
  expect(registers.read_error(0x014) && registers.read_error(0x021), "unmapped and misaligned reads are errors");
  registers.write(mrt::reg::kTsw, 0x12345678, 0x1);
  expect(registers.shadow(mrt::reg::kTsw) == ((21333 & 0xFF00) | 0x78), "a strobe keeps the other lanes");
  expect(registers.live(mrt::reg::kTsw) == 21333, "the live copy waits for a commit");
  registers.write(mrt::reg::kCtrl, 0x2, 0xF);
  expect(registers.any_pending(), "COMMIT marks the groups pending");
  registers.apply(1);
  expect(registers.live(mrt::reg::kTsw) == ((21333 & 0xFF00) | 0x78), "the timing group applies the shadow");
  uint32_t value = 1;
  expect(registers.known_read(mrt::reg::kCtrl, value) && value == 0, "command bits read 0");
  expect(registers.known_read(mrt::reg::kIlimCfg, value) && value == 0xFA, "ILIM_CFG resets to LIMIT 250, EN 0");
  registers.write(mrt::reg::kIlimCfg, 0x7FFFF123, 0xF);
  expect(registers.known_read(mrt::reg::kIlimCfg, value) && value == 0x123, "ILIM_CFG keeps LIMIT (11:0) and EN (31)");
  expect(registers.live(mrt::reg::kIlimCfg) == 0xFA, "ILIM_CFG waits for a commit with the limits group");
  registers.write(mrt::reg::kCtrl, 0x2, 0xF);
  registers.apply(3);
  expect(registers.live(mrt::reg::kIlimCfg) == 0x123, "the limits group applies ILIM_CFG");
}

// Idle ports at one edge, out of reset from edge 6, every trim at 32
mrt::PortSample quiet_sample(uint64_t edge) {
  mrt::PortSample sample;
  sample.cycle = edge;
  sample.time_ps = edge * 2500;
  sample.rst_n = edge > 5;
  sample.trim.fill(32);
  return sample;
}

// A quiet trace with one read of ID, from the model's own ports
int run_trace(uint32_t id_seen) {
  auto model = mrt::make_reference_model(mrt::ModelOptions{});
  mrt::PortSample sample;
  for (uint64_t edge = 1; edge <= 80; ++edge) {
    sample = quiet_sample(edge);
    if (edge >= 30 && edge <= 32) {
      sample.psel = true;
      sample.penable = edge >= 31;
      sample.paddr = mrt::reg::kId;
      sample.pready = edge == 32;
      sample.prdata = edge == 32 ? id_seen : 0;
    }
    model->on_edge(sample);
  }
  std::ostringstream text;
  const int misses = model->report(text);
  std::printf("%s", text.str().c_str());
  return misses;
}

// Error samples of one value with the rail off, then a STATUS read showing
// BOOST_ARMED as given; returns the report
std::string run_status_trace(int error, bool armed_seen) {
  auto model = mrt::make_reference_model(mrt::ModelOptions{});
  mrt::PortSample sample;
  for (uint64_t edge = 1; edge <= 100; ++edge) {
    sample = quiet_sample(edge);
    sample.adc_valid = edge >= 20 && edge % 16 == 0;
    sample.adc_sample = error;
    if (edge >= 70 && edge <= 72) {
      sample.psel = true;
      sample.penable = edge >= 71;
      sample.paddr = mrt::reg::kStatus;
      sample.pready = edge == 72;
      sample.prdata = edge == 72 && armed_seen ? 1u << 12 : 0;
    }
    model->on_edge(sample);
  }
  std::ostringstream text;
  model->report(text);
  return text.str();
}

// An attempt on line 0, then a launch of phase 0 and a PHASE_STATE read
// showing FINE as given; returns the report
std::string run_mode_trace(uint32_t fine_bits) {
  auto model = mrt::make_reference_model(mrt::ModelOptions{});
  mrt::PortSample sample;
  for (uint64_t edge = 1; edge <= 140; ++edge) {
    sample = quiet_sample(edge);
    sample.ring_en = edge >= 20 && edge < 40 ? 1u : 0u;
    sample.pwm = edge >= 70 && edge < 90 ? 1u : 0u;
    sample.launch = edge >= 80 && edge < 82 ? 1u : 0u;
    if (edge >= 110 && edge <= 112) {
      sample.psel = true;
      sample.penable = edge >= 111;
      sample.paddr = mrt::reg::kPhaseState;
      sample.pready = edge == 112;
      sample.prdata = edge == 112 ? fine_bits << 8 : 0;
    }
    model->on_edge(sample);
  }
  std::ostringstream text;
  model->report(text);
  return text.str();
}

// The rail enabled, a STATUS read that shows SOFTSTART with CAL_DONE, a clear
// of IRQ_STATUS.CAL_DONE, then a STATUS read and an IRQ_STATUS read showing
// CAL_DONE as given; returns the report
std::string run_cal_done_trace(bool status_seen, bool irq_seen) {
  struct Transfer {
    uint64_t setup;
    uint32_t address;
    bool write;
    uint32_t data;
  };
  const uint32_t softstart = 2u | 1u << 12;
  const Transfer transfers[] = {
      {30, mrt::reg::kCtrl, true, mrt::reg::kRailEnBit},
      {50, mrt::reg::kStatus, false, softstart | 1u << 7},
      {70, mrt::reg::kIrqStatus, true, 1u << 4},
      {90, mrt::reg::kStatus, false, softstart | (status_seen ? 1u << 7 : 0u)},
      {110, mrt::reg::kIrqStatus, false, irq_seen ? 1u << 4 : 0u},
  };
  auto model = mrt::make_reference_model(mrt::ModelOptions{});
  mrt::PortSample sample;
  for (uint64_t edge = 1; edge <= 140; ++edge) {
    sample = quiet_sample(edge);
    for (const auto& transfer : transfers) {
      if (edge < transfer.setup || edge > transfer.setup + 2) continue;
      sample.psel = true;
      sample.penable = edge > transfer.setup;
      sample.paddr = transfer.address;
      sample.pwrite = transfer.write;
      sample.pwdata = transfer.write ? transfer.data : 0;
      sample.pstrb = transfer.write ? 0xF : 0;
      sample.pready = edge == transfer.setup + 2;
      sample.prdata = sample.pready && !transfer.write ? transfer.data : 0;
    }
    model->on_edge(sample);
  }
  std::ostringstream text;
  model->report(text);
  return text.str();
}

// Phase 0 in fine mode launches on trim 40, is taken out while phase 1
// switches, runs a short attempt from trim 32 and returns; the ring at the
// return and the trim of the next launch are given; returns the report
std::string run_return_trace(bool ring_at_return, uint32_t trim_back) {
  auto model = mrt::make_reference_model(mrt::ModelOptions{});
  mrt::PortSample sample;
  for (uint64_t edge = 1; edge <= 200; ++edge) {
    sample = quiet_sample(edge);
    const bool out = edge >= 100 && edge < 120;
    sample.ps_en = edge >= 10 ? (out ? 0x2u : 0x3u) : 0u;
    const bool attempt = (edge >= 20 && edge < 40) || (edge >= 105 && edge < 112) || (ring_at_return && edge >= 105 && edge < 122);
    sample.ring_en = attempt ? 1u : 0u;
    const bool trial = edge >= 104 && edge < (ring_at_return ? 122u : 115u);
    if (edge >= 45 && !trial) sample.trim[0] = edge >= 150 ? trim_back : 40;
    sample.pwm = (edge >= 50 && edge < 70) || (edge >= 150 && edge < 170) ? 1u : 0u;
    sample.launch = (edge >= 60 && edge < 62) || (edge >= 160 && edge < 162) ? 1u : 0u;
    sample.eop = (edge >= 62 && edge < 65) || (edge >= 162 && edge < 165) ? 1u : 0u;
    model->on_edge(sample);
  }
  std::ostringstream text;
  model->report(text);
  return text.str();
}

}  // namespace

int main() {
  std::printf("model self-test: on-time arithmetic\n");
  on_time_arithmetic();
  std::printf("model self-test: loop arithmetic\n");
  loop_arithmetic();
  std::printf("model self-test: trigger hold-off and boost\n");
  trigger_hold_off();
  boost_rules();
  boost_arming();
  boost_saturation();
  boost_saturation_softstart();
  boost_rise_limit();
  std::printf("model self-test: boost picks\n");
  boost_picks();
  release_sample();
  std::printf("model self-test: current sense\n");
  current_sense();
  std::printf("model self-test: shed cancel\n");
  shed_cancel();
  std::printf("model self-test: protection\n");
  protection();
  std::printf("model self-test: register file\n");
  register_file();
  std::printf("model self-test: quiet trace\n");
  expect(run_trace(mrt::reg::kIdValue) == 0, "a quiet trace with a good ID read has no miss");
  expect(run_trace(0x12345678) > 0, "a wrong ID read is a miss");
  std::printf("model self-test: boost arming in STATUS\n");
  expect(run_status_trace(0, true).find("PASS status_boost_armed") != std::string::npos,
         "STATUS.BOOST_ARMED reads 1 after reset");
  expect(run_status_trace(0, false).find("FAIL status_boost_armed") != std::string::npos,
         "STATUS.BOOST_ARMED at 0 after reset is a miss");
  expect(run_status_trace(-101, false).find("PASS status_boost_armed") != std::string::npos,
         "e = -101 below -ON 100 disarms boost with the rail off, and STATUS shows it");
  expect(run_status_trace(-100, false).find("FAIL status_boost_armed") != std::string::npos,
         "e = -100 does not disarm boost, so BOOST_ARMED at 0 is a miss");
  std::printf("model self-test: timing mode\n");
  expect(run_mode_trace(0).find("FAIL timing_mode") != std::string::npos,
         "a launch that a later read shows in coarse-only mode is a miss");
  expect(run_mode_trace(1).find("PASS timing_mode") != std::string::npos,
         "a launch after an attempt, with fine mode read later, is no miss");
  std::printf("model self-test: CAL_DONE\n");
  expect(run_cal_done_trace(true, false).find("PASS status_cal_done") != std::string::npos,
         "STATUS.CAL_DONE holds after the startup calibration has ended");
  expect(run_cal_done_trace(false, false).find("FAIL status_cal_done") != std::string::npos,
         "STATUS.CAL_DONE at 0 in SOFTSTART after the end of calibration is a miss");
  expect(run_cal_done_trace(true, false).find("PASS irq_cal_done") != std::string::npos,
         "IRQ_STATUS.CAL_DONE stays clear after its clear");
  expect(run_cal_done_trace(true, true).find("FAIL irq_cal_done") != std::string::npos,
         "IRQ_STATUS.CAL_DONE set again with no new startup calibration is a miss");
  std::printf("model self-test: fine-mode return\n");
  expect(run_return_trace(false, 40).find("PASS fine_return") != std::string::npos,
         "a phase back with its ring off launches on its last trim");
  expect(run_return_trace(false, 32).find("FAIL fine_return") != std::string::npos,
         "a launch back on the aborted attempt's code is a miss");
  expect(run_return_trace(true, 40).find("FAIL fine_return") != std::string::npos,
         "a fine-mode phase back in rotation with its ring on is a miss");
  std::printf("%d passed, %d failed\n", passes, failures);
  std::printf(failures == 0 ? "TEST PASSED\n" : "TEST FAILED\n");
  return failures == 0 ? 0 : 1;
}
