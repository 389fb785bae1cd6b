// Channel convolution for the testbench

#include <math.h>
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#ifdef __cplusplus
extern "C" {
#endif

#define ENDS 2
#define PAIRS 4
#define HISTORY 4096
#define SCALE 65536.0

enum {
    PROBE_OFF = 0,
    PROBE_TIME = 1,
    PROBE_CONSTANT = 2
};

typedef struct {
    int start;
    int length;
    double *taps;
} response_t;

typedef struct {
    long long grid[HISTORY];
    int code[HISTORY];
    long count;
} dac_history_t;

static response_t paths[ENDS][PAIRS][ENDS][PAIRS];
static dac_history_t history[ENDS][PAIRS];
static double noise_rms;
static uint64_t noise_state[ENDS][PAIRS];
static int probe_mode;
static double probe_value;
static int through_delay[PAIRS];
static double noise_scale_open;
static long long cut_begin = -1;
static long long cut_end = -1;

// Fixed-seed noise
static uint64_t next_random(uint64_t *state) {
    uint64_t x = *state;
    x ^= x << 13;
    x ^= x >> 7;
    x ^= x << 17;
    *state = x;
    return x;
}

static double next_uniform(uint64_t *state) {
    return ((next_random(state) >> 11) + 0.5) * (1.0 / 9007199254740992.0);
}

static double next_gaussian(uint64_t *state) {
    double u1 = next_uniform(state);
    double u2 = next_uniform(state);
    return sqrt(-2.0 * log(u1)) * cos(6.283185307179586 * u2);
}

// Find one key of the meta file
static int read_meta(const char *folder, const char *key, long *value) {
    char path[1024];
    snprintf(path, sizeof(path), "%s/meta.txt", folder);
    FILE *file = fopen(path, "r");
    if (!file) {
        fprintf(stderr, "channel: missing %s\n", path);
        return -1;
    }
    char line[256];
    char name[128];
    char text[128];
    int found = 0;
    while (fgets(line, sizeof(line), file)) {
        if (sscanf(line, "%127s = %127s", name, text) == 2 && strcmp(name, key) == 0) {
            char *end;
            *value = strtol(text, &end, 10);
            found = (*end == '\0') ? 1 : -1;
            break;
        }
    }
    fclose(file);
    if (found < 0) {
        fprintf(stderr, "channel: %s in %s is not an integer\n", key, path);
    }
    return found;
}

// Read one path, or none when the case has no file for it
static int read_response(const char *folder, const char *name, response_t *response) {
    char path[1024];
    char key[160];
    long start = 0;
    long length = 0;
    snprintf(path, sizeof(path), "%s/%s.txt", folder, name);
    FILE *file = fopen(path, "r");
    if (!file) {
        return 0;
    }
    snprintf(key, sizeof(key), "%s_start", name);
    int has_start = read_meta(folder, key, &start);
    snprintf(key, sizeof(key), "%s_len", name);
    int has_length = read_meta(folder, key, &length);
    if (has_start != 1 || has_length != 1 || start < 0 || length <= 0) {
        fprintf(stderr, "channel: meta.txt lacks a valid start or length for %s\n", name);
        fclose(file);
        return -1;
    }
    response->start = (int)start;
    response->length = (int)length;
    response->taps = (double *)malloc(sizeof(double) * length);
    char line[256];
    long count = 0;
    while (fgets(line, sizeof(line), file)) {
        char *end;
        long value = strtol(line, &end, 10);
        if (end == line || (*end != '\n' && *end != '\0') || count >= length) {
            fprintf(stderr, "channel: unparsed line %ld in %s\n", count + 1, path);
            fclose(file);
            return -1;
        }
        response->taps[count++] = (double)value / SCALE;
    }
    fclose(file);
    if (count != length) {
        fprintf(stderr, "channel: %s has %ld lines, meta.txt says %ld\n", path, count, length);
        return -1;
    }
    return 1;
}

// Free the responses of every path
static void free_paths(void) {
    for (int src_end = 0; src_end < ENDS; src_end++) {
        for (int src = 0; src < PAIRS; src++) {
            for (int dst_end = 0; dst_end < ENDS; dst_end++) {
                for (int dst = 0; dst < PAIRS; dst++) {
                    free(paths[src_end][src][dst_end][dst].taps);
                }
            }
        }
    }
    memset(paths, 0, sizeof(paths));
}

// Load every path and the noise level of a channel folder
static int load_paths(const char *folder) {
    long noise_q16 = 0;
    if (read_meta(folder, "noise_rms_q16", &noise_q16) != 1) {
        fprintf(stderr, "channel: no noise_rms_q16 in %s/meta.txt\n", folder);
        return -1;
    }
    free_paths();
    noise_rms = noise_scale_open * (double)noise_q16 / SCALE;
    int loaded = 0;
    for (int src_end = 0; src_end < ENDS; src_end++) {
        for (int src = 0; src < PAIRS; src++) {
            for (int dst_end = 0; dst_end < ENDS; dst_end++) {
                for (int dst = 0; dst < PAIRS; dst++) {
                    char name[64];
                    if (src_end == dst_end && src == dst) {
                        snprintf(name, sizeof(name), "echo_%d", dst);
                    } else if (src_end == dst_end) {
                        snprintf(name, sizeof(name), "next_%d_%d", dst, src);
                    } else if (src == dst) {
                        snprintf(name, sizeof(name), "through_%d", dst);
                    } else {
                        snprintf(name, sizeof(name), "cross_%d_%d", dst, src);
                    }
                    int status = read_response(folder, name, &paths[src_end][src][dst_end][dst]);
                    if (status < 0) {
                        return -1;
                    }
                    loaded += status;
                }
            }
        }
    }
    if (loaded == 0) {
        fprintf(stderr, "channel: no response files in %s\n", folder);
        return -1;
    }
    printf("channel: %s, %d paths, noise rms %.4f LSB\n", folder, loaded, noise_rms);
    return 0;
}

// Open a channel folder and load every path
int alp_channel_open(const char *folder, int seed, double noise_scale) {
    memset(history, 0, sizeof(history));
    memset(through_delay, 0, sizeof(through_delay));
    probe_mode = PROBE_OFF;
    noise_scale_open = noise_scale;
    cut_begin = -1;
    cut_end = -1;
    for (int end = 0; end < ENDS; end++) {
        for (int pair = 0; pair < PAIRS; pair++) {
            noise_state[end][pair] = 0x9e3779b97f4a7c15ull ^ ((uint64_t)seed << 8) ^ (uint64_t)(end * PAIRS + pair + 1);
            for (int i = 0; i < 8; i++) {
                next_random(&noise_state[end][pair]);
            }
        }
    }
    return load_paths(folder);
}

// Swap in the paths of another channel folder, keeping the symbols on the line and the noise
// streams, as a cable change does
int alp_channel_switch(const char *folder) {
    return load_paths(folder);
}

// Cut every path across the cable, both directions, from a grid instant on (cut 1), or restore
// it (cut 0); a symbol sent while the cable is cut never arrives
void alp_channel_cut(int cut, long long grid) {
    if (cut) {
        cut_begin = grid;
        cut_end = -1;
    } else if (cut_begin >= 0 && cut_end < 0) {
        cut_end = grid;
    }
}

// Select a probe source for the AFE model unit test
void alp_channel_probe(int mode, double value) {
    memset(history, 0, sizeof(history));
    probe_mode = mode;
    probe_value = value;
}

// Record one DAC symbol
void alp_channel_dac(int end, int pair, long long grid, int code) {
    dac_history_t *line = &history[end][pair];
    int slot = (int)(line->count % HISTORY);
    line->grid[slot] = grid;
    line->code[slot] = code;
    line->count++;
}

// Return the last DAC symbol recorded
void alp_channel_last_dac(int end, int pair, long long *grid, int *code) {
    dac_history_t *line = &history[end][pair];
    if (line->count == 0) {
        *grid = -1;
        *code = 0;
        return;
    }
    int slot = (int)((line->count - 1) % HISTORY);
    *grid = line->grid[slot];
    *code = line->code[slot];
}

// Sum every path into one receive instant
double alp_channel_sample(int end, int pair, long long grid) {
    if (probe_mode == PROBE_TIME) {
        return (double)(grid % 1024) - 512.0;
    }
    if (probe_mode == PROBE_CONSTANT) {
        return probe_value;
    }
    double sum = 0.0;
    for (int src_end = 0; src_end < ENDS; src_end++) {
        for (int src = 0; src < PAIRS; src++) {
            const response_t *response = &paths[src_end][src][end][pair];
            if (response->length == 0) {
                continue;
            }
            const dac_history_t *line = &history[src_end][src];
            long long start = response->start;
            if (src_end != end) {
                start += through_delay[pair];
                if (cut_begin >= 0 && grid >= cut_begin && (cut_end < 0 || grid < cut_end)) {
                    continue;
                }
            }
            long oldest = line->count > HISTORY ? line->count - HISTORY : 0;
            for (long i = line->count - 1; i >= oldest; i--) {
                int slot = (int)(i % HISTORY);
                long long index = grid - line->grid[slot] - start;
                if (index < 0) {
                    continue;
                }
                if (index >= response->length) {
                    break;
                }
                if (src_end != end && cut_end >= 0 && line->grid[slot] < cut_end && grid >= cut_end) {
                    continue;
                }
                sum += line->code[slot] * response->taps[index];
            }
        }
    }
    return sum + noise_rms * next_gaussian(&noise_state[end][pair]);
}

// Sampling phase, in grid steps after the DAC instant, with the largest symbol-spaced energy of a
// through path; the first phase wins a tie
int alp_channel_best_phase(int end, int pair) {
    const response_t *response = &paths[1 - end][pair][end][pair];
    double energy[128];
    memset(energy, 0, sizeof(energy));
    for (int i = 0; i < response->length; i++) {
        energy[(i + response->start + through_delay[pair]) % 128] += response->taps[i] * response->taps[i];
    }
    int best = 0;
    for (int phase = 1; phase < 128; phase++) {
        if (energy[phase] > energy[best]) {
            best = phase;
        }
    }
    return best;
}

// Delay the through path of one pair, both directions, by whole symbols
void alp_channel_delay(int pair, int symbols) {
    through_delay[pair] = symbols * 128;
}

// Delay the through path of one pair, both directions, in grid steps of 1/128 symbol
void alp_channel_delay_grid(int pair, int grid) {
    through_delay[pair] = grid;
}

// Grid position of the largest tap of a through path, delay included
long long alp_channel_peak(int end, int pair) {
    const response_t *response = &paths[1 - end][pair][end][pair];
    int largest = 0;
    for (int i = 1; i < response->length; i++) {
        if (fabs(response->taps[i]) > fabs(response->taps[largest])) {
            largest = i;
        }
    }
    return (long long)response->start + largest + (long long)through_delay[pair];
}

#ifdef __cplusplus
}
#endif
