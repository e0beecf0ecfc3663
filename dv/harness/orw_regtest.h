#pragma once

class Vorw_top;

namespace orw {

// directed tests of the register block through APB, with failed launches as the only source of records
int run_register_test(Vorw_top *top, bool half_rate, bool first_launch);

}  // namespace orw
