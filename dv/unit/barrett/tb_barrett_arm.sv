// ============================================================================
// tb_barrett_arm.sv : stimulus and scoreboard for one modulus width
// ============================================================================

module tb_barrett_arm #(
    parameter integer MW = 36
) (
    input  logic clk,
    input  logic rst,
    output logic done
);

  localparam integer XW = 2 * MW + 4;
  localparam integer RANDOM_PER_PRIME = (MW > 16) ? 20000 : 6000;
  localparam integer TOP_SWEEP = (MW > 16) ? 2000 : 4096;

  typedef logic [127:0] big_t;

  // Smallest and largest legal 36-bit primes (p = 1 mod 2^15), then four more
  localparam logic [35:0] WIDE_PRIMES[6] = '{
      36'h800008001,
      36'hffff00001,
      36'hc497d0001,
      36'h8c78a0001,
      36'hc83d40001,
      36'hbb98d8001
  };

  // Shared stimulus
  logic          en;
  logic [  MW-1:0] p;
  logic [  MW+4:0] mu;

  logic          red_valid;
  logic [  XW-1:0] red_x;
  logic          red_out_valid;
  logic [  MW-1:0] red_out;

  logic          mul_valid;
  logic [  MW-1:0] mul_a;
  logic [  MW-1:0] mul_b;
  logic          mul_out_valid;
  logic [  MW-1:0] mul_out;
  logic          add_out_valid;
  logic [  MW-1:0] add_out;
  logic          sub_out_valid;
  logic [  MW-1:0] sub_out;

  big_t red_expect[$];
  big_t mul_expect[$];
  big_t add_expect[$];
  big_t sub_expect[$];
  int   checks = 0;
  int   primes_done = 0;

  // Devices under test
  bxm_barrett #(
      .MW(MW)
  ) u_barrett (
      .clk      (clk),
      .rst      (rst),
      .en       (en),
      .p        (p),
      .mu       (mu),
      .in_valid (red_valid),
      .in_x     (red_x),
      .out_valid(red_out_valid),
      .out_r    (red_out)
  );

  bxm_mulred #(
      .MW(MW)
  ) u_mulred (
      .clk      (clk),
      .rst      (rst),
      .en       (en),
      .p        (p),
      .mu       (mu),
      .in_valid (mul_valid),
      .in_a     (mul_a),
      .in_b     (mul_b),
      .out_valid(mul_out_valid),
      .out_r    (mul_out)
  );

  bxm_modadd #(
      .MW(MW)
  ) u_modadd (
      .clk      (clk),
      .rst      (rst),
      .en       (en),
      .p        (p),
      .in_valid (mul_valid),
      .in_a     (mul_a),
      .in_b     (mul_b),
      .out_valid(add_out_valid),
      .out_r    (add_out)
  );

  bxm_modsub #(
      .MW(MW)
  ) u_modsub (
      .clk      (clk),
      .rst      (rst),
      .en       (en),
      .p        (p),
      .in_valid (mul_valid),
      .in_a     (mul_a),
      .in_b     (mul_b),
      .out_valid(sub_out_valid),
      .out_r    (sub_out)
  );

  // Reference
  function automatic bit is_prime(input int unsigned n);
    if (n < 2) return 0;
    for (int unsigned d = 2; d * d <= n; d++) begin
      if (n % d == 0) return 0;
    end
    return 1;
  endfunction

  function automatic big_t random_below(input big_t limit);
    big_t value;
    value = {$urandom(), $urandom(), $urandom(), $urandom()};
    return value % limit;
  endfunction

  // Scoreboard
  task automatic compare(input string name, input big_t expected, input logic [MW-1:0] got);
    if (big_t'(got) !== expected) begin
      $fatal(1, "MW=%0d %s: p=%0d expected %0d got %0d", MW, name, p, expected, got);
    end
    checks++;
  endtask

  always @(posedge clk) begin
    if (!rst && en) begin
      if (red_valid) red_expect.push_back(big_t'(red_x) % big_t'(p));
      if (mul_valid) begin
        mul_expect.push_back((big_t'(mul_a) * big_t'(mul_b)) % big_t'(p));
        add_expect.push_back((big_t'(mul_a) + big_t'(mul_b)) % big_t'(p));
        sub_expect.push_back((big_t'(mul_a) + big_t'(p) - big_t'(mul_b)) % big_t'(p));
      end
      if (red_out_valid) compare("barrett", red_expect.pop_front(), red_out);
      if (mul_out_valid) compare("mulred", mul_expect.pop_front(), mul_out);
      if (add_out_valid) compare("modadd", add_expect.pop_front(), add_out);
      if (sub_out_valid) compare("modsub", sub_expect.pop_front(), sub_out);
    end
  end

  // Stimulus, one value per enabled cycle
  task automatic drive(input big_t x, input big_t a, input big_t b);
    red_valid <= 1'b1;
    red_x     <= x[XW-1:0];
    mul_valid <= 1'b1;
    mul_a     <= a[MW-1:0];
    mul_b     <= b[MW-1:0];
    do begin
      en <= ($urandom_range(0, 9) != 0);
      @(posedge clk);
    end while (!en);
    red_valid <= 1'b0;
    mul_valid <= 1'b0;
  endtask

  task automatic drain;
    en <= 1'b1;
    repeat (12) @(posedge clk);
    if (red_expect.size() != 0 || mul_expect.size() != 0) begin
      $fatal(1, "MW=%0d: results missing after drain", MW);
    end
  endtask

  task automatic run_prime(input big_t prime);
    big_t pm1;
    big_t limit;
    pm1 = prime - 1;
    limit = big_t'(1) << XW;
    p  <= prime[MW-1:0];
    mu <= (big_t'(1) << XW) / prime;
    @(posedge clk);

    // Lazy sums of (p - 1)^2 up to ten terms
    for (int k = 1; k <= 10; k++) drive(pm1 * pm1 * k, pm1, pm1);

    // Top of the input range
    for (int k = 0; k < TOP_SWEEP; k++) drive(limit - 1 - k, pm1, big_t'(k) % prime);

    // Multiples of p and their neighbours
    for (int k = 0; k < 200; k++) begin
      big_t m;
      m = random_below(limit / prime) * prime;
      drive(m, 0, pm1);
      drive(m + pm1, pm1, 0);
      if (m != 0) drive(m - 1, 0, 0);
    end

    // Random values, full range and below 10 p^2
    for (int k = 0; k < RANDOM_PER_PRIME; k++) begin
      drive(random_below(limit), random_below(prime), random_below(prime));
      drive(random_below(pm1 * pm1 * 10 + 1), random_below(prime), random_below(prime));
    end

    drain();
    primes_done++;
  endtask

  initial begin
    done      = 1'b0;
    en        = 1'b1;
    red_valid = 1'b0;
    mul_valid = 1'b0;
    red_x     = '0;
    mul_a     = '0;
    mul_b     = '0;
    p         = '0;
    mu        = '0;
    @(negedge rst);
    @(posedge clk);
    if (MW > 16) begin
      foreach (WIDE_PRIMES[i]) run_prime(big_t'(WIDE_PRIMES[i]));
    end else begin
      for (int unsigned n = (1 << (MW - 1)) + 1; n < (1 << MW); n++) begin
        if (is_prime(n)) run_prime(big_t'(n));
      end
    end
    $display("MW=%0d: %0d primes, %0d checks", MW, primes_done, checks);
    done = 1'b1;
  end

endmodule
