#pragma once

class Vorw_top;

namespace orw {

// directed tests of the register block through APB, with failed launches as the only source of records
int run_register_test(Vorw_top *top, bool half_rate, bool first_launch);

// ERRQ_POP against a record arriving at a full queue, and the fall of irq after a pop, cycle by cycle
int run_queue_pop_test(Vorw_top *top, bool half_rate);

}  // namespace orw
