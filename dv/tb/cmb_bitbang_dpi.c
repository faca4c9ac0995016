/* remote_bitbang server on loopback and the OpenOCD child that talks to it */

#define _GNU_SOURCE
#include <errno.h>
#include <fcntl.h>
#include <netinet/in.h>
#include <netinet/tcp.h>
#include <poll.h>
#include <signal.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>
#include <sys/prctl.h>
#include <sys/socket.h>
#include <sys/types.h>
#include <sys/wait.h>
#include <time.h>
#include <unistd.h>
#include <arpa/inet.h>

/* Verilator compiles this file as C++ */
#ifdef __cplusplus
extern "C" {
#endif

#define ACCEPT_TIMEOUT_MS 30000
#define LINE_MAX_CHARS 1024

static int listen_fd = -1;
static int conn_fd = -1;
static int output_fd = -1;
static pid_t child = -1;
static int child_status = -1;

static unsigned char rx_buf[4096];
static size_t rx_len;
static size_t rx_pos;

static char line_buf[LINE_MAX_CHARS];
static size_t line_len;
static char result_line[LINE_MAX_CHARS];

static long long now_ms(void)
{
    struct timespec ts;
    clock_gettime(CLOCK_MONOTONIC, &ts);
    return (long long)ts.tv_sec * 1000 + ts.tv_nsec / 1000000;
}

static void close_fd(int *fd)
{
    if (*fd >= 0) {
        close(*fd);
        *fd = -1;
    }
}

/* Echo OpenOCD's output with a prefix, so none of its lines can pass for a
   test verdict, and keep the result line for the testbench. */
static void take_line(void)
{
    line_buf[line_len] = '\0';
    printf("openocd: %s\n", line_buf);
    if (strstr(line_buf, "MBIST RESULT") != NULL) {
        strncpy(result_line, strstr(line_buf, "MBIST RESULT"), sizeof(result_line) - 1);
        result_line[sizeof(result_line) - 1] = '\0';
    }
    line_len = 0;
}

static void pump_output(void)
{
    char chunk[1024];
    ssize_t got;
    if (output_fd < 0)
        return;
    while ((got = read(output_fd, chunk, sizeof(chunk))) > 0) {
        for (ssize_t k = 0; k < got; k++) {
            if (chunk[k] == '\n' || line_len == LINE_MAX_CHARS - 1)
                take_line();
            if (chunk[k] != '\n' && chunk[k] != '\r')
                line_buf[line_len++] = chunk[k];
        }
    }
    if (got == 0) {
        if (line_len > 0)
            take_line();
        close_fd(&output_fd);
    }
    fflush(stdout);
}

static int reap_child(int block)
{
    int status;
    pid_t done;
    if (child <= 0)
        return 1;
    done = waitpid(child, &status, block ? 0 : WNOHANG);
    if (done != child)
        return 0;
    if (WIFEXITED(status))
        child_status = WEXITSTATUS(status);
    else if (WIFSIGNALED(status))
        child_status = 128 + WTERMSIG(status);
    child = -1;
    return 1;
}

static void stop_everything(void)
{
    close_fd(&conn_fd);
    close_fd(&listen_fd);
    if (child > 0) {
        kill(child, SIGKILL);
        reap_child(1);
    }
    pump_output();
    close_fd(&output_fd);
}

int cmb_bitbang_start(const char *config_path)
{
    struct sockaddr_in address;
    socklen_t length = sizeof(address);
    int pipe_fds[2];
    int port;
    int one = 1;
    char port_command[64];
    long long deadline;

    result_line[0] = '\0';
    child_status = -1;
    rx_len = rx_pos = 0;
    line_len = 0;

    listen_fd = socket(AF_INET, SOCK_STREAM, 0);
    if (listen_fd < 0) {
        perror("remote_bitbang socket");
        return -1;
    }
    setsockopt(listen_fd, SOL_SOCKET, SO_REUSEADDR, &one, sizeof(one));
    memset(&address, 0, sizeof(address));
    address.sin_family = AF_INET;
    address.sin_addr.s_addr = htonl(INADDR_LOOPBACK);
    address.sin_port = 0;
    if (bind(listen_fd, (struct sockaddr *)&address, sizeof(address)) < 0
        || listen(listen_fd, 1) < 0
        || getsockname(listen_fd, (struct sockaddr *)&address, &length) < 0) {
        perror("remote_bitbang bind");
        close_fd(&listen_fd);
        return -1;
    }
    port = ntohs(address.sin_port);
    printf("remote_bitbang server on 127.0.0.1 port %d\n", port);

    if (pipe(pipe_fds) < 0) {
        perror("remote_bitbang pipe");
        close_fd(&listen_fd);
        return -1;
    }
    snprintf(port_command, sizeof(port_command), "remote_bitbang port %d", port);
    fflush(stdout);
    child = fork();
    if (child < 0) {
        perror("remote_bitbang fork");
        close(pipe_fds[0]);
        close(pipe_fds[1]);
        close_fd(&listen_fd);
        return -1;
    }
    if (child == 0) {
        /* The child dies with the simulator, so no OpenOCD is left behind */
        prctl(PR_SET_PDEATHSIG, SIGKILL);
        dup2(pipe_fds[1], 1);
        dup2(pipe_fds[1], 2);
        close(pipe_fds[0]);
        close(pipe_fds[1]);
        close(listen_fd);
        execlp("openocd", "openocd",
               "-c", "gdb_port disabled",
               "-c", "tcl_port disabled",
               "-c", "telnet_port disabled",
               "-c", "adapter driver remote_bitbang",
               "-c", "remote_bitbang host 127.0.0.1",
               "-c", port_command,
               "-f", config_path,
               (char *)NULL);
        fprintf(stderr, "cannot run openocd: %s\n", strerror(errno));
        _exit(127);
    }
    close(pipe_fds[1]);
    output_fd = pipe_fds[0];
    fcntl(output_fd, F_SETFL, O_NONBLOCK);

    deadline = now_ms() + ACCEPT_TIMEOUT_MS;
    while (now_ms() < deadline) {
        struct pollfd fds[2] = {{listen_fd, POLLIN, 0}, {output_fd, POLLIN, 0}};
        int ready = poll(fds, output_fd >= 0 ? 2 : 1, 100);
        pump_output();
        if (ready > 0 && (fds[0].revents & POLLIN)) {
            conn_fd = accept(listen_fd, NULL, NULL);
            if (conn_fd >= 0) {
                setsockopt(conn_fd, IPPROTO_TCP, TCP_NODELAY, &one, sizeof(one));
                close_fd(&listen_fd);
                return port;
            }
        }
        if (reap_child(0)) {
            printf("openocd exited with status %d before connecting\n", child_status);
            stop_everything();
            return -1;
        }
    }
    printf("openocd did not connect within %d ms\n", ACCEPT_TIMEOUT_MS);
    stop_everything();
    return -1;
}

/* Next command byte, -1 on time-out, -2 when OpenOCD closed the socket */
int cmb_bitbang_next(int timeout_ms)
{
    long long deadline = now_ms() + timeout_ms;
    if (conn_fd < 0)
        return -2;
    while (rx_pos == rx_len) {
        struct pollfd fds[2] = {{conn_fd, POLLIN, 0}, {output_fd, POLLIN, 0}};
        long long left = deadline - now_ms();
        int ready;
        if (left <= 0)
            return -1;
        ready = poll(fds, output_fd >= 0 ? 2 : 1, left > 100 ? 100 : (int)left);
        pump_output();
        if (ready > 0 && (fds[0].revents & (POLLIN | POLLHUP | POLLERR))) {
            ssize_t got = recv(conn_fd, rx_buf, sizeof(rx_buf), 0);
            if (got <= 0) {
                close_fd(&conn_fd);
                return -2;
            }
            rx_len = (size_t)got;
            rx_pos = 0;
        }
    }
    return rx_buf[rx_pos++];
}

void cmb_bitbang_reply(int value)
{
    unsigned char byte = (unsigned char)value;
    if (conn_fd >= 0 && send(conn_fd, &byte, 1, MSG_NOSIGNAL) != 1)
        close_fd(&conn_fd);
}

/* OpenOCD's exit status, or -1 if it had to be killed */
int cmb_bitbang_finish(int timeout_ms)
{
    long long deadline = now_ms() + timeout_ms;
    close_fd(&conn_fd);
    close_fd(&listen_fd);
    while (child > 0 && now_ms() < deadline) {
        struct pollfd fds[1] = {{output_fd, POLLIN, 0}};
        poll(fds, output_fd >= 0 ? 1 : 0, 50);
        pump_output();
        reap_child(0);
    }
    if (child > 0) {
        printf("openocd still running after %d ms, killed\n", timeout_ms);
        stop_everything();
        return -1;
    }
    for (int tries = 0; tries < 100 && output_fd >= 0; tries++) {
        struct pollfd fds[1] = {{output_fd, POLLIN, 0}};
        poll(fds, 1, 10);
        pump_output();
    }
    return child_status;
}

const char *cmb_bitbang_result(void)
{
    return result_line;
}

#ifdef __cplusplus
}
#endif
