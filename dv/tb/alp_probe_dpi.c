// Probe log writer for the top-level testbench

#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#ifdef __cplusplus
extern "C" {
#endif

#define RECORD_MAX 256
#define REC_TEXT 1

static FILE *probe_file;
static int probe_piped;

// Write one record: a header word (kind, end, count) and count payload words
static void write_record(int kind, int end, int count, const int32_t *values) {
    uint32_t header = ((uint32_t)(kind & 0xff) << 24) | ((uint32_t)(end & 0xff) << 16) | (uint32_t)(count & 0xffff);
    fwrite(&header, sizeof(header), 1, probe_file);
    fwrite(values, sizeof(int32_t), (size_t)count, probe_file);
}

// Open the log, through gzip when the name ends in .gz
int alp_probe_open(const char *path) {
    size_t length = strlen(path);
    if (length > 3 && strcmp(path + length - 3, ".gz") == 0) {
        char command[1200];
        snprintf(command, sizeof(command), "gzip -1 -c > '%s'", path);
        probe_file = popen(command, "w");
        probe_piped = 1;
    } else {
        probe_file = fopen(path, "wb");
        probe_piped = 0;
    }
    if (!probe_file) {
        fprintf(stderr, "probe: cannot open %s\n", path);
        return -1;
    }
    return 0;
}

void alp_probe_close(void) {
    if (!probe_file) {
        return;
    }
    if (probe_piped) {
        pclose(probe_file);
    } else {
        fclose(probe_file);
    }
    probe_file = NULL;
}

void alp_probe_record(int kind, int end, int count, const int *values) {
    if (!probe_file || count < 0 || count > RECORD_MAX) {
        return;
    }
    write_record(kind, end, count, (const int32_t *)values);
}

// Text records carry the header lines, NUL-padded to whole words
void alp_probe_text(int end, const char *text) {
    int32_t words[RECORD_MAX];
    size_t length = strlen(text);
    if (!probe_file) {
        return;
    }
    if (length > sizeof(words) - 1) {
        length = sizeof(words) - 1;
    }
    memset(words, 0, sizeof(words));
    memcpy(words, text, length);
    write_record(REC_TEXT, end, (int)((length + 4) / 4), words);
}

#ifdef __cplusplus
}
#endif
