#define CAP 15
#include "bound_capped_int.S"
