/* Floating-point reference and stimulus source for the FFT unit testbench */

#include <math.h>
#include <stdint.h>

/* Some simulators build this file as C++ */
#ifdef __cplusplus
extern "C" {
#endif

#define MODEL_MAX_POINTS 2048
#define MODEL_PI 3.14159265358979323846

static double input_re[MODEL_MAX_POINTS];
static double input_im[MODEL_MAX_POINTS];
static double output_re[MODEL_MAX_POINTS];
static double output_im[MODEL_MAX_POINTS];
static int input_count;
static uint64_t random_state = 1;

/* Stimulus */

void fft_model_seed(int seed) {
  random_state = 0x9e3779b97f4a7c15ULL ^ (uint64_t)(uint32_t)seed;
}

/* splitmix64 */
static uint64_t next_random(void) {
  uint64_t z = (random_state += 0x9e3779b97f4a7c15ULL);
  z = (z ^ (z >> 30)) * 0xbf58476d1ce4e5b9ULL;
  z = (z ^ (z >> 27)) * 0x94d049bb133111ebULL;
  return z ^ (z >> 31);
}

static double next_unit(void) {
  return (double)(next_random() >> 11) * (1.0 / 9007199254740992.0);
}

int fft_model_uniform(int low, int high) {
  uint64_t span = (uint64_t)((int64_t)high - (int64_t)low + 1);
  return (int)((int64_t)low + (int64_t)(next_random() % span));
}

/* Standard normal sample */
double fft_model_normal(void) {
  double u1 = next_unit();
  double u2 = next_unit();
  if (u1 < 1e-300) u1 = 1e-300;
  return sqrt(-2.0 * log(u1)) * cos(2.0 * MODEL_PI * u2);
}

/* Transform */

void fft_model_clear(void) { input_count = 0; }

void fft_model_push(int re, int im) {
  if (input_count < MODEL_MAX_POINTS) {
    input_re[input_count] = re;
    input_im[input_count] = im;
    input_count++;
  }
}

/* Direct DFT of the pushed samples: sum x[n] exp(-+j 2 pi n k / N), no 1/N */
void fft_model_transform(int inverse) {
  static double cos_table[MODEL_MAX_POINTS];
  static double sin_table[MODEL_MAX_POINTS];
  int points = input_count;
  double direction = inverse ? 1.0 : -1.0;
  for (int t = 0; t < points; t++) {
    cos_table[t] = cos(2.0 * MODEL_PI * t / points);
    sin_table[t] = direction * sin(2.0 * MODEL_PI * t / points);
  }
  for (int k = 0; k < points; k++) {
    double acc_re = 0.0;
    double acc_im = 0.0;
    int t = 0;
    for (int n = 0; n < points; n++) {
      acc_re += input_re[n] * cos_table[t] - input_im[n] * sin_table[t];
      acc_im += input_re[n] * sin_table[t] + input_im[n] * cos_table[t];
      t += k;
      if (t >= points) t -= points;
    }
    output_re[k] = acc_re;
    output_im[k] = acc_im;
  }
}

double fft_model_re(int k) { return output_re[k]; }

double fft_model_im(int k) { return output_im[k]; }

#ifdef __cplusplus
}
#endif
