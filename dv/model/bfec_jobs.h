#ifndef BFEC_JOBS_H
#define BFEC_JOBS_H

#include <stdlib.h>
#include <string.h>
#include <sys/types.h>
#include <sys/wait.h>
#include <unistd.h>

/* Frames of one point split over forked workers. Each worker writes one result of
   result_size bytes to its pipe, and the parent adds them into sum in job order. */
typedef void (*bfec_job_worker_t)(int job, long frames, int fd);
typedef void (*bfec_job_add_t)(void *sum, const void *part);

static int bfec_run_jobs(int jobs, long frames, size_t result_size, bfec_job_worker_t worker,
                         bfec_job_add_t add, void *sum)
{
    int *fds = calloc((size_t)jobs, sizeof(*fds));
    pid_t *pids = calloc((size_t)jobs, sizeof(*pids));
    void *part = malloc(result_size);
    int bad = !fds || !pids || !part;

    memset(sum, 0, result_size);
    for (int j = 0; j < jobs && !bad; j++) {
        int pipefd[2];
        long share = frames / jobs + (j < frames % jobs);
        if (pipe(pipefd)) {
            bad = 1;
            jobs = j;
            break;
        }
        pids[j] = fork();
        if (pids[j] == 0) {
            close(pipefd[0]);
            worker(j, share, pipefd[1]);
            _exit(0);
        }
        close(pipefd[1]);
        fds[j] = pipefd[0];
    }
    for (int j = 0; j < jobs && fds && pids && part; j++) {
        int status;
        if (read(fds[j], part, result_size) != (ssize_t)result_size)
            bad = 1;
        else
            add(sum, part);
        close(fds[j]);
        waitpid(pids[j], &status, 0);
        bad |= !WIFEXITED(status) || WEXITSTATUS(status) != 0;
    }
    free(fds);
    free(pids);
    free(part);
    return bad ? -1 : 0;
}

#endif
