#pragma once

#include <cstdint>
#include <map>

// false in the netlist build (KLT_NO_PROBE), where every function below but probe_clear() fails the
// test that calls it
bool probe_bound();

// what the probe bound into klt_top has seen since the last probe_clear()
const std::map<uint32_t, uint64_t> &probe_update_cycles();  // msg_idx to the cycle of its HupdUpdate
uint64_t probe_repeats();                                   // msg_idx values updated twice
void probe_clear();

// each group's mode in effect, and the first cycle that showed its present value
bool probe_group_wide(unsigned group);
uint64_t probe_mode_cycle(unsigned group);
