#pragma once

#include "orw_model.h"
#include "orw_workload.h"

namespace orw {

// checks the test's own expectations (expected traps, clean exits, memory words) against the model's final state
int check_expectations(const Workload &workload, const Model &model);

}  // namespace orw
