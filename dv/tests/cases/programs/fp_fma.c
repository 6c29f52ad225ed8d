#include <stdint.h>

#define N 6

volatile double scale = 0.5;
volatile int size = N;

double a[N][N], b[N][N], c[N][N];
double coefficient[8] = {1.0, -2.0, 3.0, -4.0, 5.0, -6.0, 7.0, -8.0};

__attribute__((noinline)) static double horner(double x)
{
    double result = coefficient[7];

    for (int i = 6; i >= 0; i--)
        result = __builtin_fma(result, x, coefficient[i]);
    return result;
}

__attribute__((noinline)) static void matmul(int n)
{
    for (int i = 0; i < n; i++)
        for (int j = 0; j < n; j++) {
            double sum = 0.0;
            for (int k = 0; k < n; k++)
                sum = __builtin_fma(a[i][k], b[k][j], sum);
            c[i][j] = sum;
        }
}

__attribute__((noinline)) static double newton_sqrt(double x)
{
    double guess = x;

    for (int i = 0; i < 30; i++)
        guess = __builtin_fma(0.5, guess, 0.5 * x / guess);
    return guess;
}

__attribute__((noinline)) static double dot(const double *x, const double *y, int n)
{
    double sum = 0.0;

    for (int i = 0; i < n; i++)
        sum = __builtin_fma(x[i], y[i], sum);
    return sum;
}

int main(void)
{
    int n = size;

    /* identity times a integer matrix is exact */
    for (int i = 0; i < n; i++)
        for (int j = 0; j < n; j++) {
            a[i][j] = (double)((i * 7 + j * 3) % 11) - 5.0;
            b[i][j] = i == j ? 1.0 : 0.0;
        }
    matmul(n);
    for (int i = 0; i < n; i++)
        for (int j = 0; j < n; j++)
            if (c[i][j] != a[i][j])
                return 1;

    /* polynomial at small integers against a plain sum */
    for (int x = -3; x <= 3; x++) {
        double power = 1.0, plain = 0.0;
        for (int i = 0; i < 8; i++) {
            plain += coefficient[i] * power;
            power *= x;
        }
        if (horner((double)x) != plain)
            return 2;
    }

    /* iteration against the square root instruction */
    for (int i = 1; i < 20; i++) {
        double value = i * scale + 1.0;
        double root = newton_sqrt(value);
        double diff = root - __builtin_sqrt(value);
        if (diff > 1e-12 || diff < -1e-12)
            return 3;
    }

    /* dot product of rows with small integers */
    double expected = 0.0;
    for (int k = 0; k < n; k++)
        expected += a[0][k] * a[1][k];
    if (dot(a[0], a[1], n) != expected)
        return 4;

    /* conversions and compares against integer arithmetic */
    int64_t total = 0, integer_total = 0;
    for (int i = 0; i < n; i++)
        for (int j = 0; j < n; j++) {
            float narrow = (float)c[i][j];
            int64_t value = (i * 7 + j * 3) % 11 - 5;
            total += (int64_t)(narrow * 4.0f) + (c[i][j] < 0.0 ? 1 : 0);
            integer_total += value * 4 + (value < 0 ? 1 : 0);
        }
    if (total != integer_total)
        return 5;
    return 0;
}
