// Estimate jobs and the record that the estimate rules give for them.
typedef struct {
  int        nimg;
  int        weight[IMAGES_MAX];
  int        ones[IMAGES_MAX];
  int        mb;
  dgn_geom_t geom;
  bit        drop;
} est_job_t;

function automatic int est_stored_bits(est_job_t job);
  int s, m, p;
  s = 512 * (int'(job.geom.size) + 1);
  m = 8 * int'(job.geom.mq);
  p = 8 * int'(job.geom.pq);
  return 8 * (s + m) + 256 * job.mb - p;
endfunction

// The record as the estimate rules define it
function automatic dgn_est_record_t est_expected(est_job_t job);
  dgn_est_record_t r;
  int b, count, least, first, last, a, c, mid, d, n, q;
  bit part[IMAGES_MAX];
  b = est_stored_bits(job);
  r = '0;
  count = 0;
  least = -1;
  for (int k = 0; k < IMAGES_MAX; k++) begin
    part[k] = 1'b0;
    if (k < job.nimg) begin
      r.image[k].weight = SYND_WEIGHT_W'(job.weight[k]);
      r.image[k].ones = EST_ONES_W'(job.ones[k]);
      part[k] = 3 * b <= 8 * job.ones[k] && 8 * job.ones[k] <= 5 * b &&
          job.weight[k] < 112 * job.mb;
    end
    if (part[k]) begin
      count++;
      if (least < 0 || job.weight[k] < least) least = job.weight[k];
    end
    r.part[k] = part[k];
  end
  r.count = NIMG_W'(count);
  r.few = count < 3;
  r.stored = EST_ONES_W'(b);
  if (count == 0) begin
    r.least = EST_NO_WEIGHT;
    return r;
  end
  first = 0;
  while (!(part[first] && job.weight[first] == least)) first++;
  last = first;
  while (last + 1 < job.nimg && part[last+1] && job.weight[last+1] == least) last++;
  r.least = SYND_WEIGHT_W'(least);
  r.first = NIMG_W'(first);
  r.last = NIMG_W'(last);
  r.edge_lo = first == 0 || !part[first-1];
  r.edge_hi = last == job.nimg - 1 || !part[last+1];
  if (first == last && !r.edge_lo && !r.edge_hi) begin
    a = job.weight[first-1];
    mid = job.weight[first];
    c = job.weight[first+1];
    d = a - 2 * mid + c;
    n = 4 * (a - c);
    q = (2 * (n < 0 ? -n : n) + d) / (2 * d);
    r.offset = EST_OFFSET_W'(n < 0 ? -q : q);
  end
  return r;
endfunction

// Random geometry, ones near the band edges, weights around a parabola with ties
function automatic est_job_t est_random_job();
  est_job_t job;
  int b, centre, curve, floor_w, pick;
  job.nimg = $urandom_range(1, IMAGES_MAX);
  job.mb = 12 + 4 * $urandom_range(2);
  job.geom = '{
      size: 3'($urandom_range(7)),
      mq: 4'($urandom_range(MQ_MAX)),
      pq: 6'($urandom_range(PQ_MAX))
  };
  job.drop = $urandom_range(15) == 0;
  b = est_stored_bits(job);
  centre = $urandom_range(0, 8 * (IMAGES_MAX - 1));
  curve = $urandom_range(1, 400);
  floor_w = $urandom_range(3) == 0 ? 0 : $urandom_range(0, 600);
  for (int k = 0; k < IMAGES_MAX; k++) begin
    job.weight[k] = 0;
    job.ones[k]   = 0;
    if (k < job.nimg) begin
      int x;
      x = 8 * k - centre;
      job.weight[k] = floor_w + (curve * x * x) / 64 + $urandom_range(0, 3);
      if ($urandom_range(7) == 0) job.weight[k] = $urandom_range(0, 2 ** SYND_WEIGHT_W - 1);
      if ($urandom_range(9) == 0) job.weight[k] = 112 * job.mb - $urandom_range(0, 1);
      if (job.weight[k] > 2 ** SYND_WEIGHT_W - 1) job.weight[k] = 2 ** SYND_WEIGHT_W - 1;
      pick = $urandom_range(9);
      if (pick == 0) job.ones[k] = (3 * b + 7) / 8 - $urandom_range(0, 1);
      else if (pick == 1) job.ones[k] = 5 * b / 8 + $urandom_range(0, 1);
      else if (pick == 2) job.ones[k] = $urandom_range(0, b);
      else job.ones[k] = $urandom_range((3 * b + 7) / 8, 5 * b / 8);
    end
  end
  return job;
endfunction
