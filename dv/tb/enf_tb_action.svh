typedef enum {
  ACTION_CYCLE,
  ACTION_POWER,
  ACTION_ENABLE,
  ACTION_RESET_ASSERT,
  ACTION_RESET_RELEASE,
  ACTION_CASE
} enf_tb_action_e;

class enf_tp_mark;
  bit              driven;
  longint unsigned sample_edge;
endclass

class enf_tb_action;
  enf_tb_action_e kind;
  bit             valid;
  enf_word_t      data;
  int unsigned    node;
  bit             value;
  int             case_id;
  string          name;
  enf_tp_mark     mark;

  function new(input enf_tb_action_e kind);
    this.kind = kind;
  endfunction
endclass
