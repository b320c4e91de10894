// =============================================================================
// ks_tb_math.svh
// Complex arithmetic, transforms and random numbers
// =============================================================================

// -----------------------------------------------------------------------------
// Complex values
// -----------------------------------------------------------------------------
localparam real PI = 3.14159265358979323846;

typedef struct {
  real re;
  real im;
} cplx_t;

typedef cplx_t cplx_array_t[];

function automatic cplx_t cx(real re, real im = 0.0);
  cplx_t value;
  value.re = re;
  value.im = im;
  return value;
endfunction

function automatic cplx_t cadd(cplx_t a, cplx_t b);
  return cx(a.re + b.re, a.im + b.im);
endfunction

function automatic cplx_t csub(cplx_t a, cplx_t b);
  return cx(a.re - b.re, a.im - b.im);
endfunction

function automatic cplx_t cmul(cplx_t a, cplx_t b);
  return cx(a.re * b.re - a.im * b.im, a.re * b.im + a.im * b.re);
endfunction

function automatic cplx_t cconj(cplx_t a);
  return cx(a.re, -a.im);
endfunction

function automatic cplx_t cscale(cplx_t a, real factor);
  return cx(a.re * factor, a.im * factor);
endfunction

function automatic real cabs2(cplx_t a);
  return a.re * a.re + a.im * a.im;
endfunction

function automatic real carg(cplx_t a);
  return $atan2(a.im, a.re);
endfunction

function automatic cplx_t cexpj(real angle);
  return cx($cos(angle), $sin(angle));
endfunction

function automatic cplx_t cdiv(cplx_t a, cplx_t b);
  real denominator = cabs2(b);
  return cscale(cmul(a, cconj(b)), 1.0 / denominator);
endfunction

// Wrap into [-pi, pi)
function automatic real wrap_angle(real angle);
  real turns = $floor((angle + PI) / (2.0 * PI));
  return angle - 2.0 * PI * turns;
endfunction

function automatic real db10(real ratio);
  return 10.0 * $log10(ratio);
endfunction

function automatic real from_db20(real decibels);
  return $pow(10.0, decibels / 20.0);
endfunction

function automatic real abs_real(real value);
  return value < 0.0 ? -value : value;
endfunction

function automatic int round_int(real value);
  return value < 0.0 ? -$rtoi(-value + 0.5) : $rtoi(value + 0.5);
endfunction

function automatic int log2_int(int value);
  int result = 0;
  while ((1 << result) < value) result++;
  return result;
endfunction

function automatic int bit_reverse(int value, int width);
  int result = 0;
  for (int b = 0; b < width; b++) begin
    if (value[b]) result |= 1 << (width - 1 - b);
  end
  return result;
endfunction

// -----------------------------------------------------------------------------
// Transforms
// -----------------------------------------------------------------------------
// Unnormalized forward transform, exp(-j 2 pi k n / N); the inverse carries 1/N
class ks_fft;

  static function void transform(ref cplx_t data[], input bit inverse);
    int n = data.size();
    int stages = log2_int(n);
    real direction = inverse ? 1.0 : -1.0;

    // Bit-reversed reorder
    for (int i = 0; i < n; i++) begin
      int j = bit_reverse(i, stages);
      if (i < j) begin
        cplx_t swap = data[i];
        data[i] = data[j];
        data[j] = swap;
      end
    end

    // Butterflies
    for (int span = 2; span <= n; span <<= 1) begin
      int half = span / 2;
      for (int k = 0; k < half; k++) begin
        cplx_t twiddle = cexpj(direction * 2.0 * PI * k / span);
        for (int base = 0; base < n; base += span) begin
          cplx_t upper = data[base + k];
          cplx_t lower = cmul(data[base + k + half], twiddle);
          data[base + k] = cadd(upper, lower);
          data[base + k + half] = csub(upper, lower);
        end
      end
    end

    if (inverse) begin
      for (int i = 0; i < n; i++) data[i] = cscale(data[i], 1.0 / n);
    end
  endfunction

  static function cplx_array_t forward(cplx_t data[]);
    cplx_t result[] = data;
    transform(result, 1'b0);
    return result;
  endfunction

  static function cplx_array_t inverse(cplx_t data[]);
    cplx_t result[] = data;
    transform(result, 1'b1);
    return result;
  endfunction

endclass

// Small dense complex solve, Gaussian elimination with partial pivoting
function automatic cplx_array_t solve_complex(cplx_t matrix[][], cplx_t rhs[]);
  int size = rhs.size();
  cplx_t a[][] = matrix;
  cplx_t b[] = rhs;
  cplx_t x[] = new[size];

  for (int column = 0; column < size; column++) begin
    int pivot = column;
    for (int row = column + 1; row < size; row++) begin
      if (cabs2(a[row][column]) > cabs2(a[pivot][column])) pivot = row;
    end
    if (pivot != column) begin
      cplx_t row_swap[] = a[pivot];
      cplx_t value_swap = b[pivot];
      a[pivot] = a[column];
      a[column] = row_swap;
      b[pivot] = b[column];
      b[column] = value_swap;
    end
    for (int row = column + 1; row < size; row++) begin
      cplx_t factor = cdiv(a[row][column], a[column][column]);
      for (int k = column; k < size; k++) a[row][k] = csub(a[row][k], cmul(factor, a[column][k]));
      b[row] = csub(b[row], cmul(factor, b[column]));
    end
  end

  for (int row = size - 1; row >= 0; row--) begin
    cplx_t sum = b[row];
    for (int k = row + 1; k < size; k++) sum = csub(sum, cmul(a[row][k], x[k]));
    x[row] = cdiv(sum, a[row][row]);
  end
  return x;
endfunction

// -----------------------------------------------------------------------------
// Random numbers
// -----------------------------------------------------------------------------
// SplitMix64, so that a seed gives the same waveform in every simulator
class ks_rng;

  local longint unsigned state;
  local bit              have_spare;
  local real             spare;

  function new(longint unsigned seed);
    state = seed ^ 64'h9E37_79B9_7F4A_7C15;
    have_spare = 1'b0;
  endfunction

  function longint unsigned next64();
    longint unsigned z;
    state += 64'h9E37_79B9_7F4A_7C15;
    z = state;
    z = (z ^ (z >> 30)) * 64'hBF58_476D_1CE4_E5B9;
    z = (z ^ (z >> 27)) * 64'h94D0_49BB_1331_11EB;
    return z ^ (z >> 31);
  endfunction

  // Uniform in [0, 1)
  function real uniform();
    longint unsigned bits = next64() >> 11;
    return real'(bits) / 9007199254740992.0;
  endfunction

  function real range(real low, real high);
    return low + (high - low) * uniform();
  endfunction

  // Integer in [low, high]
  function int integer_in(int low, int high);
    longint unsigned span = longint'(high - low + 1);
    return low + int'(next64() % span);
  endfunction

  function bit coin();
    return next64() >> 63;
  endfunction

  function real gauss();
    real radius;
    real angle;
    if (have_spare) begin
      have_spare = 1'b0;
      return spare;
    end
    radius = $sqrt(-2.0 * $ln(1.0 - uniform()));
    angle = 2.0 * PI * uniform();
    spare = radius * $sin(angle);
    have_spare = 1'b1;
    return radius * $cos(angle);
  endfunction

  // Circular complex Gaussian of the given variance
  function cplx_t cgauss(real variance);
    real sigma = $sqrt(variance / 2.0);
    real re = sigma * gauss();
    real im = sigma * gauss();
    return cx(re, im);
  endfunction

endclass
