// cycle start times, images and agreed contexts of a running network
class tb_timeline;
  longint  epoch;
  tb_image segment_image[$];
  longint  segment_first[$];
  longint  segment_start[$];
  longint  context_first[$];
  int      context_value[$];
  int      mode_cache   [$];

  function new(longint epoch, tb_image image);
    this.epoch = epoch;
    segment_image.push_back(image);
    segment_first.push_back(0);
    segment_start.push_back(epoch);
    context_first.push_back(0);
    context_value.push_back(0);
  endfunction

  function automatic int segment_of(longint cycle);
    int found = 0;
    foreach (segment_first[i]) if (segment_first[i] <= cycle) found = i;
    return found;
  endfunction

  function automatic longint cycle_start(longint cycle);
    int seg = segment_of(cycle);
    return segment_start[seg] + (cycle - segment_first[seg]) * segment_image[seg].cycle_len;
  endfunction

  function automatic tb_image image_of(longint cycle);
    return segment_image[segment_of(cycle)];
  endfunction

  function automatic int cycle_len(longint cycle);
    return image_of(cycle).cycle_len;
  endfunction

  // a bank committed for cycle n runs from cycle n on
  function automatic void add_commit(longint cycle, tb_image image);
    longint start = cycle_start(cycle);
    segment_image.push_back(image);
    segment_first.push_back(cycle);
    segment_start.push_back(start);
    mode_cache.delete();
  endfunction

  // the decision of this cycle and later carries the context
  function automatic void set_context(longint cycle, int value);
    context_first.push_back(cycle);
    context_value.push_back(value);
    mode_cache.delete();
  endfunction

  function automatic int context_of(longint cycle);
    int value = 0;
    foreach (context_first[i]) if (context_first[i] <= cycle) value = context_value[i];
    return value;
  endfunction

  // the old image's branch chain picks the mode of the first cycle of a new one
  function automatic int mode_of(longint cycle);
    if (cycle < 0) return -1;
    if (mode_cache.size() == 0) mode_cache.push_back(0);
    while (mode_cache.size() <= cycle) begin
      longint  last = mode_cache.size() - 1;
      tb_image image = image_of(last);
      mode_cache.push_back(image.next_mode[mode_cache[last]][context_of(last)]);
    end
    return mode_cache[cycle];
  endfunction

  // cycle that contains a time, -1 before the epoch
  function automatic longint cycle_at(longint at_time);
    int seg = 0;
    if (at_time < epoch) return -1;
    foreach (segment_start[i]) if (segment_start[i] <= at_time) seg = i;
    return segment_first[seg] + (at_time - segment_start[seg]) / segment_image[seg].cycle_len;
  endfunction
endclass
