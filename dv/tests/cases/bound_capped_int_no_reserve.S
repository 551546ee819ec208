#define CAP 23
#include "bound_capped_int.S"
