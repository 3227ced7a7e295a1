// pd_stretch with an older branch resolved about when N's line returns
// #tb: probe_on_store 1
// #tb: axi_delay 13 20
// #tb: count_from @first_stale
// #tb: count_min SQ_PREDECODE 36
#define NEAR 1
#include "harness.h"
#include "pd_stretch.h"
