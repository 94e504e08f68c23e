// Coverage closure tests of the top-level harness
#pragma once

#include <cstdint>
#include <memory>
#include <string>
#include <vector>

#include "chj_random_stim.h"
#include "chj_stimulus.h"

namespace chj {

// Names of the closure tests, each one test of the harness
std::vector<std::string> CoverageTestNames();

// Knob set of a closure test that runs the random stimulus alone, false for any other name
bool CoverageKnobs(const std::string& test, StimKnobs& knobs);

// Stimulus of a closure test that changes the random stimulus's inputs, nullptr for any other name
std::unique_ptr<Stimulus> MakeCoverageStimulus(const std::string& test, uint64_t seed);

}  // namespace chj
