// Top-level harness scenarios

#pragma once

#include <string>
#include <vector>

namespace pl {

class Env;

// Drop-copy record from last beat to its lane decision, from the specification
constexpr int kDcLaneLatency = 9;

std::vector<std::string> scenario_names();
bool run_scenario(Env& env, const std::string& name);

}  // namespace pl
