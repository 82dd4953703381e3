// Register window command packing

typedef struct {
  logic [11:0] addr;
  logic [31:0] data;
} cay_axi_write_t;

localparam logic [11:0] RegId = 12'h000;
localparam logic [11:0] RegVersion = 12'h004;
localparam logic [11:0] RegBuild = 12'h008;
localparam logic [11:0] RegEngine = 12'h00c;
localparam logic [11:0] RegStatus = 12'h010;
localparam logic [11:0] RegIrqEnable = 12'h014;
localparam logic [11:0] RegFifoFree = 12'h018;
localparam logic [11:0] RegCmd = 12'h01c;
localparam logic [11:0] RegLookups = 12'h020;
localparam logic [11:0] RegBanks = 12'h024;
localparam logic [11:0] RegDataBase = 12'h100;
localparam logic [11:0] RegReadbackBase = 12'h200;

// Image widths of the tables, in bits
localparam int unsigned ClassImageBits = 53;
localparam int unsigned MaskImageBits = 16;
localparam int unsigned RangeImageBits = 32;
localparam int unsigned ActionImageBits = 64;
localparam int unsigned RootImageBits = 1040;
localparam int unsigned TrieImageBits = 1024;
localparam int unsigned ResultImageBits = 52;
localparam int unsigned RuleImageBits = 241;
localparam int unsigned RuleValidImageBits = 1;

function automatic logic [31:0] cmd_word(cay_acl_pkg::cay_opcode_e opcode,
                                         cay_acl_pkg::cay_table_e table_id, int unsigned index,
                                         bit clear);
  cay_acl_pkg::cay_cmd_reg_t c;
  c = '0;
  c.opcode = opcode;
  c.clear = clear;
  c.table_id = table_id;
  c.index = cay_acl_pkg::CmdIndexWidth'(index);
  return c;
endfunction

function automatic int unsigned trie_index(int unsigned stage, int unsigned word);
  return stage * 1024 + word;
endfunction

function automatic void push_table_write(ref cay_axi_write_t q[$],
                                         input cay_acl_pkg::cay_table_e table_id,
                                         input int unsigned index,
                                         input logic [cay_acl_pkg::StagingBits-1:0] image,
                                         input int unsigned bits);
  cay_axi_write_t w;

  // Stage the image words, then the WRITE
  for (int k = 0; k < int'((bits + 31) / 32); k++) begin
    w.addr = RegDataBase + 12'(4 * k);
    w.data = image[32*k+:32];
    q.push_back(w);
  end
  w.addr = RegCmd;
  w.data = cmd_word(cay_acl_pkg::OpWrite, table_id, index, 1'b0);
  q.push_back(w);
endfunction

function automatic void push_flip(ref cay_axi_write_t q[$]);
  cay_axi_write_t w;
  w.addr = RegCmd;
  w.data = cmd_word(cay_acl_pkg::OpFlip, cay_acl_pkg::TableClass, 0, 1'b0);
  q.push_back(w);
endfunction

function automatic void push_read(ref cay_axi_write_t q[$], input cay_acl_pkg::cay_table_e table_id,
                                  input int unsigned index, input bit clear);
  cay_axi_write_t w;
  w.addr = RegCmd;
  w.data = cmd_word(cay_acl_pkg::OpRead, table_id, index, clear);
  q.push_back(w);
endfunction
