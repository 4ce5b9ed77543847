#include <stdint.h>
#include <string.h>

#define FB_CANON_NAN 0x7FC00000u

#ifdef __cplusplus
extern "C" {
#endif

static float to_float(int bits)
{
    uint32_t u = (uint32_t)bits;
    float f;
    memcpy(&f, &u, sizeof f);
    return f;
}

static int to_bits(float f)
{
    uint32_t u;
    if (f != f) {
        return (int)FB_CANON_NAN;
    }
    memcpy(&u, &f, sizeof u);
    return (int)u;
}

static int is_nan_bits(int bits)
{
    uint32_t u = (uint32_t)bits;
    return ((u & 0x7F800000u) == 0x7F800000u) && ((u & 0x007FFFFFu) != 0);
}

int fb_dpi_fp32_add(int a, int b)
{
    volatile float sum = to_float(a) + to_float(b);
    return to_bits(sum);
}

int fb_dpi_fp32_mul(int a, int b)
{
    volatile float prod = to_float(a) * to_float(b);
    return to_bits(prod);
}

/* signed zeros compare equal, so max and min settle them by the sign bit */
int fb_dpi_fp32_max(int a, int b)
{
    float fa = to_float(a);
    float fb = to_float(b);
    if (is_nan_bits(a) || is_nan_bits(b)) {
        return (int)FB_CANON_NAN;
    }
    if (fa == 0.0f && fb == 0.0f) {
        return (int)((uint32_t)a & (uint32_t)b);
    }
    return fa > fb ? a : b;
}

int fb_dpi_fp32_min(int a, int b)
{
    float fa = to_float(a);
    float fb = to_float(b);
    if (is_nan_bits(a) || is_nan_bits(b)) {
        return (int)FB_CANON_NAN;
    }
    if (fa == 0.0f && fb == 0.0f) {
        return (int)((uint32_t)a | (uint32_t)b);
    }
    return fa < fb ? a : b;
}

double fb_dpi_fp32_to_double(int a)
{
    return (double)to_float(a);
}

#ifdef __cplusplus
}
#endif
