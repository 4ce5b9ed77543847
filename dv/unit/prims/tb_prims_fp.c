#include <stdint.h>
#include <string.h>

#define CANON_NAN 0x7FC00000u

/* the simulator may build this file as C++ */
#ifdef __cplusplus
extern "C" {
#endif

static float from_bits(int bits)
{
    uint32_t word = (uint32_t)bits;
    float value;
    memcpy(&value, &word, sizeof value);
    return value;
}

static int to_bits(float value)
{
    uint32_t word;
    if (value != value) {
        return (int)CANON_NAN;
    }
    memcpy(&word, &value, sizeof word);
    return (int)word;
}

static int is_nan(int bits)
{
    uint32_t word = (uint32_t)bits;
    return (word & 0x7F800000u) == 0x7F800000u && (word & 0x007FFFFFu) != 0;
}

int tb_prims_fp_add(int a, int b)
{
    volatile float sum = from_bits(a) + from_bits(b);
    return to_bits(sum);
}

int tb_prims_fp_mul(int a, int b)
{
    volatile float prod = from_bits(a) * from_bits(b);
    return to_bits(prod);
}

/* zeros compare equal in C, so the sign bit settles max(+0, -0) and min(+0, -0) */
int tb_prims_fp_max(int a, int b)
{
    float x = from_bits(a);
    float y = from_bits(b);
    if (is_nan(a) || is_nan(b)) {
        return (int)CANON_NAN;
    }
    if (x == 0.0f && y == 0.0f) {
        return (int)((uint32_t)a & (uint32_t)b);
    }
    return x > y ? a : b;
}

int tb_prims_fp_min(int a, int b)
{
    float x = from_bits(a);
    float y = from_bits(b);
    if (is_nan(a) || is_nan(b)) {
        return (int)CANON_NAN;
    }
    if (x == 0.0f && y == 0.0f) {
        return (int)((uint32_t)a | (uint32_t)b);
    }
    return x < y ? a : b;
}

#ifdef __cplusplus
}
#endif
