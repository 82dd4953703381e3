// Two-entry model queue

// Include this inside a module that names the entry width QueueWidth, because a
// function cannot take a parameter of its own.

// Step the queue: the oldest entry leaves first, then an arrival joins behind
function automatic void step_queue(
    input logic [1:0][QueueWidth-1:0] queue, input logic [1:0] count, input logic leave,
    input logic arrive, input logic [QueueWidth-1:0] entry,
    output logic [1:0][QueueWidth-1:0] queue_next, output logic [1:0] count_next);
  queue_next = queue;
  count_next = count;
  if (leave && (count != '0)) begin
    queue_next[0] = queue[1];
    count_next = count - 1'b1;
  end
  if (arrive && (count_next != 2'd2)) begin
    queue_next[count_next[0]] = entry;
    count_next = count_next + 1'b1;
  end
endfunction
