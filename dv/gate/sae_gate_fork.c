// Icarus VPI tasks that split one replay into branches continuing from the same state
#include <errno.h>
#include <signal.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>
#include <sys/types.h>
#include <sys/wait.h>
#include <time.h>
#include <unistd.h>

#include "vpi_user.h"

#define MAX_BRANCHES 8

static pid_t children[MAX_BRANCHES];
static int child_count;
static int slots[2] = {-1, -1};

static void stop(const char *what)
{
    vpi_printf("sae_gate_fork: %s (%s)\n", what, strerror(errno));
    vpi_control(vpiFinish, 1);
}

static int int_argument(vpiHandle args)
{
    s_vpi_value value = {.format = vpiIntVal};
    vpi_get_value(vpi_scan(args), &value);
    return value.value.integer;
}

static void give_slot(void)
{
    char token = 's';
    if (slots[1] >= 0 && write(slots[1], &token, 1) != 1)
        stop("cannot return a run slot");
}

static int take_slot(void)
{
    char token;
    for (;;) {
        ssize_t got = read(slots[0], &token, 1);
        if (got == 1)
            return 0;
        if (got < 0 && errno == EINTR)
            continue;
        return -1;
    }
}

// $sae_fork(branches, parallel, log1, log2, ...) returns the branch number of the process
static PLI_INT32 fork_calltf(PLI_BYTE8 *unused)
{
    vpiHandle call = vpi_handle(vpiSysTfCall, NULL);
    vpiHandle args = vpi_iterate(vpiArgument, call);
    s_vpi_value value;
    char logs[MAX_BRANCHES][1024];
    int branches, parallel, branch = 0;
    (void)unused;

    branches = int_argument(args);
    parallel = int_argument(args);
    if (branches < 1 || branches > MAX_BRANCHES || parallel < 1) {
        vpi_printf("sae_gate_fork: bad branch count %d or parallel count %d\n", branches, parallel);
        vpi_control(vpiFinish, 1);
        return 0;
    }
    for (int i = 1; i < branches; i++) {
        vpiHandle log = vpi_scan(args);
        if (!log) {
            vpi_printf("sae_gate_fork: no log file for branch %d\n", i);
            vpi_control(vpiFinish, 1);
            return 0;
        }
        value.format = vpiStringVal;
        vpi_get_value(log, &value);
        snprintf(logs[i], sizeof logs[i], "%s", value.value.str);
    }

    // One token per run slot, so at most parallel branches simulate at a time
    if (pipe(slots) != 0) {
        stop("cannot make the slot pipe");
        return 0;
    }
    for (int i = 0; i < parallel; i++)
        give_slot();

    vpi_flush();
    fflush(stdout);
    fflush(stderr);
    for (int i = 1; i < branches; i++) {
        pid_t pid = fork();
        if (pid < 0) {
            stop("fork failed");
            return 0;
        }
        if (pid == 0) {
            branch = i;
            child_count = 0;
            if (!freopen(logs[i], "w", stdout)) {
                stop("cannot open the branch log");
                _exit(2);
            }
            dup2(fileno(stdout), fileno(stderr));
            break;
        }
        children[child_count++] = pid;
    }

    if (take_slot() != 0)
        stop("cannot take a run slot");

    value.format = vpiIntVal;
    value.value.integer = branch;
    vpi_put_value(call, &value, NULL, vpiNoDelay);
    return 0;
}

// $sae_join() frees the run slot. In the first branch it also waits for the others and returns
// how many of them did not exit normally.
static PLI_INT32 join_calltf(PLI_BYTE8 *unused)
{
    vpiHandle call = vpi_handle(vpiSysTfCall, NULL);
    s_vpi_value value = {.format = vpiIntVal};
    int failed = 0;
    (void)unused;

    give_slot();
    vpi_flush();
    fflush(stdout);
    for (int i = 0; i < child_count; i++) {
        int status;
        while (waitpid(children[i], &status, 0) < 0) {
            if (errno != EINTR) {
                status = -1;
                break;
            }
        }
        if (status == -1 || !WIFEXITED(status) || WEXITSTATUS(status) != 0) {
            vpi_printf("sae_gate_fork: branch %d ended abnormally (status %d)\n", i + 1, status);
            failed++;
        }
    }
    child_count = 0;

    value.value.integer = failed;
    vpi_put_value(call, &value, NULL, vpiNoDelay);
    return 0;
}

// $sae_seconds() returns the wall-clock seconds since the first call
static PLI_INT32 seconds_calltf(PLI_BYTE8 *unused)
{
    static struct timespec start;
    struct timespec now;
    s_vpi_value value = {.format = vpiIntVal};
    (void)unused;

    clock_gettime(CLOCK_MONOTONIC, &now);
    if (start.tv_sec == 0)
        start = now;
    value.value.integer = (int)(now.tv_sec - start.tv_sec);
    vpi_put_value(vpi_handle(vpiSysTfCall, NULL), &value, NULL, vpiNoDelay);
    return 0;
}

static PLI_INT32 int_sizetf(PLI_BYTE8 *unused)
{
    (void)unused;
    return 32;
}

static void register_tasks(void)
{
    s_vpi_systf_data fork_task = {vpiSysFunc, vpiIntFunc, "$sae_fork", fork_calltf, NULL, int_sizetf, NULL};
    s_vpi_systf_data join_task = {vpiSysFunc, vpiIntFunc, "$sae_join", join_calltf, NULL, int_sizetf, NULL};
    s_vpi_systf_data seconds_task = {vpiSysFunc, vpiIntFunc, "$sae_seconds", seconds_calltf, NULL, int_sizetf,
                                     NULL};
    vpi_register_systf(&fork_task);
    vpi_register_systf(&join_task);
    vpi_register_systf(&seconds_task);
}

void (*vlog_startup_routines[])(void) = {register_tasks, NULL};
